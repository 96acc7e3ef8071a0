# The row stage of the store loads the read data and the request on every
# cycle instead of only behind a valid read. The changed row is written to
# its slot only in the cycle after a valid read, when both stages hold the
# same row. The stage registers, the changed row and the valid bit that
# writes it (also seen as the pending list's ready_mark port) are left
# unmatched, so the proof of each slot sees the valid bit follow the read.
# The macros behind the RAM wrapper are boxes.
[gold]
read_verilog -sv -lib @GOLD@/rtl/mem/fakeram7_2048x39.sv @GOLD@/rtl/mem/fakeram7_256x34.sv @GOLD@/rtl/mem/fakeram7_256x32.sv
read_slang --top gmb_vec_coef_store @GOLD@/rtl/vec/gmb_vec_pkg.sv @GOLD@/rtl/common/gmb_ram_sp.sv @GOLD@/rtl/vec/gmb_vec_coef_pend.sv @GOLD@/rtl/vec/gmb_vec_coef_store.sv
prep -top gmb_vec_coef_store
memory_map
opt_clean

[gate]
read_verilog -sv -lib @GATE@/rtl/mem/fakeram7_2048x39.sv @GATE@/rtl/mem/fakeram7_256x34.sv @GATE@/rtl/mem/fakeram7_256x32.sv
read_slang --top gmb_vec_coef_store @GATE@/rtl/vec/gmb_vec_pkg.sv @GATE@/rtl/common/gmb_ram_sp.sv @GATE@/rtl/vec/gmb_vec_coef_pend.sv @GATE@/rtl/vec/gmb_vec_coef_store.sv
prep -top gmb_vec_coef_store
memory_map
opt_clean

[match gmb_vec_coef_store]
gold-nomatch rmw_row_s2
gold-nomatch rmw_req_s2
gold-nomatch rmw_new_row
gold-nomatch rmw_valid_s2
gold-nomatch *ready_mark

[strategy sat]
use sat
depth 5
