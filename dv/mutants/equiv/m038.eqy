# The rounding stage loads on every cycle instead of only behind a valid
# product. The add stage takes its value only in the cycle after a valid
# product, so it sees the same value either way. The stage is the same in
# every lane group, so the one-line build's single group is enough.
[gold]
read_slang -G NUM_LINES=1 -G LANES=8 --top gmb_cor_lanes @GOLD@/rtl/pkg/gmb_pkg.sv @GOLD@/rtl/cor/gmb_cor_pkg.sv @GOLD@/rtl/cor/gmb_cor_lanes.sv
prep -top gmb_cor_lanes
memory_map
opt_clean

[gate]
read_slang -G NUM_LINES=1 -G LANES=8 --top gmb_cor_lanes @GATE@/rtl/pkg/gmb_pkg.sv @GATE@/rtl/cor/gmb_cor_pkg.sv @GATE@/rtl/cor/gmb_cor_lanes.sv
prep -top gmb_cor_lanes
memory_map
opt_clean

[match gmb_cor_lanes]
gold-nomatch shifted_*

[strategy sat]
use sat
depth 5
