`verilator_config
// the macro pin lists exist only to lint the macro build; one file holds all four and nothing drives their inputs
lint_off -rule DECLFILENAME -file "*syn/bcp_macros_bb.v"
lint_off -rule UNUSEDSIGNAL -file "*syn/bcp_macros_bb.v"
// a row narrower than its macros leaves the top columns of the last macro unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/bcp_ram_1p.v" -match "*rdata_pad*"
// the decision engine takes the shape codes on its own fixed schedule; the shape unit's column tag is checked by the bound latency checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/bcp_top.v" -match "*'shape_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bcp_top.v" -match "*'shape_col'*"
// the pile-up unit takes the strip image on the tower mapper's valid; the strip mapper's own valid is checked against it by the bound latency checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/bcp_top.v" -match "*'strip_image_valid'*"
// control masks side errors by the lanes' keep flags, so the active SIDE_ENABLE goes unread here
lint_off -rule UNUSEDSIGNAL -file "*rtl/bcp_top.v" -match "*'side_enable_active'*"
