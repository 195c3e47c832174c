`include "bcp_defines.vh"

module bcp_control_axil (
    input wire clk,
    input wire rst_n,

    input  wire [`BCP_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [ `BCP_REG_DATA_W-1:0] s_axil_wdata,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [`BCP_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [ `BCP_REG_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,

    output wire                        local_write,
    output wire [`BCP_AXIL_ADDR_W-1:0] local_addr,
    output wire [ `BCP_REG_DATA_W-1:0] local_wdata,
    input  wire [ `BCP_REG_DATA_W-1:0] local_rdata,
    input  wire                        local_err,
    input  wire                        commit_pending,

    output wire [                        `BCP_REG_ADDR_W-1:0] m_reg_addr,
    output wire [                        `BCP_REG_DATA_W-1:0] m_reg_wdata,
    output wire                                               m_reg_write,
    output wire                                               m_reg_read,
    output wire [                `BCP_RB_UNITS_WITH_SIDE-1:0] m_reg_sel,
    input  wire [`BCP_RB_UNITS_WITH_SIDE*`BCP_REG_DATA_W-1:0] s_reg_rdata,
    input  wire [                `BCP_RB_UNITS_WITH_SIDE-1:0] s_reg_ack,
    input  wire [                `BCP_RB_UNITS_WITH_SIDE-1:0] s_reg_err
);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ACCEPT = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_RESP = 2'd3;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  localparam [4:0] REPLY_TIMEOUT = 5'd16;

  // shadowed ranges
  localparam [`BCP_AXIL_ADDR_W-1:0] SLOT_LAST = `BCP_ADDR_MAP_SLOT_BASE + 4 * (`BCP_NUM_SLOTS - 1);
  localparam [`BCP_AXIL_ADDR_W-1:0] MASK_LAST = `BCP_ADDR_MAP_MASK_BASE + 4 * (`BCP_MAP_MASK_WORDS - 1);
  localparam [`BCP_AXIL_ADDR_W-1:0] STRIP_GROUP_LAST =
      `BCP_ADDR_STRIP_GROUP_BASE + 4 * (`BCP_NUM_STRIP_GROUPS - 1);

  reg  [                        1:0] state_reg;
  reg  [                        1:0] state_next;
  reg                                write_reg;
  reg                                write_next;
  reg  [        `BCP_REG_ADDR_W-1:0] addr_reg;
  reg  [        `BCP_REG_ADDR_W-1:0] addr_next;
  reg  [        `BCP_REG_DATA_W-1:0] wdata_reg;
  reg  [        `BCP_REG_DATA_W-1:0] wdata_next;
  reg                                awready_reg;
  reg                                awready_next;
  reg                                wready_reg;
  reg                                wready_next;
  reg                                arready_reg;
  reg                                arready_next;
  reg                                bvalid_reg;
  reg                                bvalid_next;
  reg                                rvalid_reg;
  reg                                rvalid_next;
  reg  [                        1:0] resp_reg;
  reg  [                        1:0] resp_next;
  reg  [        `BCP_REG_DATA_W-1:0] rdata_reg;
  reg  [        `BCP_REG_DATA_W-1:0] rdata_next;
  reg                                reg_write_reg;
  reg                                reg_write_next;
  reg                                reg_read_reg;
  reg                                reg_read_next;
  reg  [`BCP_RB_UNITS_WITH_SIDE-1:0] sel_reg;
  reg  [`BCP_RB_UNITS_WITH_SIDE-1:0] sel_next;
  reg  [                        4:0] wait_reg;
  reg  [                        4:0] wait_next;

  // region decode
  wire [                        5:0] region;
  wire [                        5:0] rx_link;
  wire                               is_local;
  wire                               play_region;
  reg  [`BCP_RB_UNITS_WITH_SIDE-1:0] unit_sel;
  wire [       `BCP_AXIL_ADDR_W-1:0] byte_addr;
  wire                               shadowed;
  wire                               refused;

  assign region = addr_reg[`BCP_REG_ADDR_W-1:10];
  assign rx_link = addr_reg[9:4];
  assign is_local = (region == `BCP_REGION_CTRL);

  // tower links at 0x10000, strip links at 0x20000, side inputs at 0x30000
  assign play_region = (region[5:4] == `BCP_REGION_PLAY) || (region[5:4] == `BCP_REGION_STRIP_PLAY)
      || (region[5:4] == `BCP_REGION_SIDE_PLAY);

  always @(*) begin
    unit_sel = {`BCP_RB_UNITS_WITH_SIDE{1'b0}};
    case (region)
      `BCP_REGION_RX:        unit_sel[`BCP_RB_RX] = (rx_link < `BCP_NUM_RX_LINKS);
      `BCP_REGION_ALIGN:     unit_sel[`BCP_RB_ALIGN] = 1'b1;
      `BCP_REGION_SIDE:      unit_sel[`BCP_RB_SIDE_ALIGN] = 1'b1;
      `BCP_REGION_MAP_LO:    unit_sel[`BCP_RB_MAP] = 1'b1;
      `BCP_REGION_MAP_HI:    unit_sel[`BCP_RB_MAP] = 1'b1;
      `BCP_REGION_STRIP_MAP: unit_sel[`BCP_RB_STRIP_MAP] = 1'b1;
      `BCP_REGION_PILEUP:    unit_sel[`BCP_RB_PILEUP] = 1'b1;
      `BCP_REGION_DEC_LO:    unit_sel[`BCP_RB_DEC] = 1'b1;
      `BCP_REGION_DEC_HI:    unit_sel[`BCP_RB_DEC] = 1'b1;
      `BCP_REGION_READOUT: begin
        unit_sel[`BCP_RB_PIPE]   = (addr_reg[9:6] == 4'd0);
        unit_sel[`BCP_RB_DERAND] = (addr_reg[9:6] != 4'd0);
      end
      `BCP_REGION_JET:       unit_sel[`BCP_RB_JET] = 1'b1;
      `BCP_REGION_ENERGY:    unit_sel[`BCP_RB_ENERGY] = 1'b1;
      default:               unit_sel[`BCP_RB_PLAY] = play_region;
    endcase
  end

  assign byte_addr = {addr_reg, 2'b00};
  assign shadowed = (byte_addr == `BCP_ADDR_ALIGN_LATENCY)
      || (byte_addr == `BCP_ADDR_ALIGN_SKEW_LIMIT)
      || (byte_addr == `BCP_ADDR_ALIGN_STRIP_ENABLE)
      || ((byte_addr >= `BCP_ADDR_MAP_SLOT_BASE) && (byte_addr <= SLOT_LAST))
      || ((byte_addr >= `BCP_ADDR_MAP_MASK_BASE) && (byte_addr <= MASK_LAST))
      || ((byte_addr >= `BCP_ADDR_STRIP_GROUP_BASE) && (byte_addr <= STRIP_GROUP_LAST))
      || (region == `BCP_REGION_PILEUP)
      || (region == `BCP_REGION_DEC_LO)
      || (region == `BCP_REGION_DEC_HI)
      || (region == `BCP_REGION_JET)
      || (region == `BCP_REGION_ENERGY)
      || ((byte_addr >= `BCP_ADDR_RO_TOWER_OFFSET) && (byte_addr <= `BCP_ADDR_RO_RESULT_SLICES))
      || (byte_addr == `BCP_ADDR_RO_JET_SLICES)
      || (byte_addr == `BCP_ADDR_RO_FINE_SLICES)
      || (byte_addr == `BCP_ADDR_SIDE_ENABLE)
      || (byte_addr == `BCP_ADDR_SIDE_DELAY)
      || (byte_addr == `BCP_ADDR_CHIP_ID)
      || (byte_addr == `BCP_ADDR_RO_SIDE_SLICES);

  assign refused = write_reg && commit_pending && shadowed;

  // reply of the selected unit
  reg     [`BCP_REG_DATA_W-1:0] unit_rdata;
  wire                          unit_ack;
  wire                          unit_err;
  integer                       unit;

  always @(*) begin
    unit_rdata = {`BCP_REG_DATA_W{1'b0}};
    for (unit = 0; unit < `BCP_RB_UNITS_WITH_SIDE; unit = unit + 1) begin
      if (sel_reg[unit]) begin
        unit_rdata = unit_rdata | s_reg_rdata[unit*`BCP_REG_DATA_W+:`BCP_REG_DATA_W];
      end
    end
  end

  assign unit_ack = |(s_reg_ack & sel_reg);
  assign unit_err = |(s_reg_err & s_reg_ack & sel_reg);

  always @(*) begin
    state_next     = state_reg;
    write_next     = write_reg;
    addr_next      = addr_reg;
    wdata_next     = wdata_reg;
    awready_next   = 1'b0;
    wready_next    = 1'b0;
    arready_next   = 1'b0;
    bvalid_next    = bvalid_reg;
    rvalid_next    = rvalid_reg;
    resp_next      = resp_reg;
    rdata_next     = rdata_reg;
    reg_write_next = 1'b0;
    reg_read_next  = 1'b0;
    sel_next       = sel_reg;
    wait_next      = wait_reg;

    case (state_reg)
      // the write goes first when both are presented
      ST_IDLE: begin
        if (s_axil_awvalid && s_axil_wvalid) begin
          state_next   = ST_ACCEPT;
          write_next   = 1'b1;
          addr_next    = s_axil_awaddr[`BCP_AXIL_ADDR_W-1:2];
          wdata_next   = s_axil_wdata;
          awready_next = 1'b1;
          wready_next  = 1'b1;
        end else if (s_axil_arvalid) begin
          state_next   = ST_ACCEPT;
          write_next   = 1'b0;
          addr_next    = s_axil_araddr[`BCP_AXIL_ADDR_W-1:2];
          arready_next = 1'b1;
        end
      end

      // handshake cycle, also the cycle a control register is accessed
      ST_ACCEPT: begin
        if (is_local) begin
          state_next  = ST_RESP;
          resp_next   = local_err ? RESP_SLVERR : RESP_OKAY;
          rdata_next  = (local_err || write_reg) ? {`BCP_REG_DATA_W{1'b0}} : local_rdata;
          bvalid_next = write_reg;
          rvalid_next = !write_reg;
        end else if ((unit_sel != {`BCP_RB_UNITS_WITH_SIDE{1'b0}}) && !refused) begin
          state_next     = ST_WAIT;
          reg_write_next = write_reg;
          reg_read_next  = !write_reg;
          sel_next       = unit_sel;
          wait_next      = 5'd0;
        end else begin
          state_next  = ST_RESP;
          resp_next   = RESP_SLVERR;
          rdata_next  = {`BCP_REG_DATA_W{1'b0}};
          bvalid_next = write_reg;
          rvalid_next = !write_reg;
        end
      end

      ST_WAIT: begin
        if (unit_ack || (wait_reg == REPLY_TIMEOUT)) begin
          state_next = ST_RESP;
          resp_next = (unit_ack && !unit_err) ? RESP_OKAY : RESP_SLVERR;
          rdata_next = (unit_ack && !unit_err && !write_reg) ? unit_rdata : {`BCP_REG_DATA_W{1'b0}};
          bvalid_next = write_reg;
          rvalid_next = !write_reg;
          sel_next = {`BCP_RB_UNITS_WITH_SIDE{1'b0}};
        end else begin
          wait_next = wait_reg + 1'b1;
        end
      end

      default: begin
        if ((bvalid_reg && s_axil_bready) || (rvalid_reg && s_axil_rready)) begin
          state_next  = ST_IDLE;
          bvalid_next = 1'b0;
          rvalid_next = 1'b0;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= ST_IDLE;
      awready_reg   <= 1'b0;
      wready_reg    <= 1'b0;
      arready_reg   <= 1'b0;
      bvalid_reg    <= 1'b0;
      rvalid_reg    <= 1'b0;
      reg_write_reg <= 1'b0;
      reg_read_reg  <= 1'b0;
      sel_reg       <= {`BCP_RB_UNITS_WITH_SIDE{1'b0}};
    end else begin
      state_reg     <= state_next;
      awready_reg   <= awready_next;
      wready_reg    <= wready_next;
      arready_reg   <= arready_next;
      bvalid_reg    <= bvalid_next;
      rvalid_reg    <= rvalid_next;
      reg_write_reg <= reg_write_next;
      reg_read_reg  <= reg_read_next;
      sel_reg       <= sel_next;
    end
  end

  // payload registers need no reset
  always @(posedge clk) begin
    write_reg <= write_next;
    addr_reg  <= addr_next;
    wdata_reg <= wdata_next;
    resp_reg  <= resp_next;
    rdata_reg <= rdata_next;
    wait_reg  <= wait_next;
  end

  // gated so that nothing is offered in the first cycle of reset either
  assign s_axil_awready = awready_reg && rst_n;
  assign s_axil_wready  = wready_reg && rst_n;
  assign s_axil_arready = arready_reg && rst_n;
  assign s_axil_bvalid  = bvalid_reg && rst_n;
  assign s_axil_bresp   = resp_reg;
  assign s_axil_rvalid  = rvalid_reg && rst_n;
  assign s_axil_rresp   = resp_reg;
  assign s_axil_rdata   = rdata_reg;

  assign local_write    = (state_reg == ST_ACCEPT) && is_local && write_reg;
  assign local_addr     = byte_addr;
  assign local_wdata    = wdata_reg;

  assign m_reg_addr     = addr_reg;
  assign m_reg_wdata    = wdata_reg;
  assign m_reg_write    = reg_write_reg;
  assign m_reg_read     = reg_read_reg;
  assign m_reg_sel      = sel_reg;

  // addresses are word aligned
  wire unused_low_bits;

  assign unused_low_bits = &{1'b0, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

endmodule
