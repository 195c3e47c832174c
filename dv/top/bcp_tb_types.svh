typedef bit [63:0] bcp_word_t;

class bcp_xing;
  int unsigned seq;
  int unsigned bunch;
  bit accept;
  int unsigned event_number;
  bit bcr, ecr;
  bit is_commit_target;
  longint unsigned p0_cycle;
endclass

class bcp_released;
  int unsigned seq;
  int unsigned bunch;
  bcp_word_t frame[12][10];
  bit [7:0] status[12];
  bit [47:0] enable[12];
  bcp_word_t strip_frame[10][10];
  bit [7:0] strip_status[10];
  bit [7:0] map_version;
  bcp_word_t result[10];
  bcp_word_t jet[10];
  longint unsigned release_cycle;
endclass

class bcp_ro_settings;
  int unsigned tower_offset, result_offset, tower_slices, result_slices, jet_slices;
endclass

// shared error count, read by tb before it prints the verdict
int unsigned bcp_error_count = 0;

function automatic void bcp_error(string msg);
  bcp_error_count++;
  $error("%s", msg);
endfunction

// reflected crc-32 over 64-bit words fed lsb first
function automatic bit [31:0] bcp_crc_step(bit [31:0] crc, bcp_word_t word);
  for (int b = 0; b < 64; b++) begin
    bit fb = crc[0] ^ word[b];
    crc = crc >> 1;
    if (fb) crc ^= 32'hEDB88320;
  end
  return crc;
endfunction

function automatic bit [31:0] bcp_crc9(bcp_word_t words[10]);
  bit [31:0] crc = 32'hFFFFFFFF;
  for (int w = 0; w < 9; w++) crc = bcp_crc_step(crc, words[w]);
  return ~crc;
endfunction

function automatic int unsigned bcp_bunch_add(int unsigned bunch, int delta);
  int value = (int'(bunch) + delta) % 3564;
  if (value < 0) value += 3564;
  return value;
endfunction
