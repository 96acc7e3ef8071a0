# The default of a line mux that every line index of the line card overrides.
# The one-line build never forwards another line to the correlator.
[gold]
read_slang -G NUM_LINES=4 -G LOG2N_MAX=13 -G SAMPLES_PER_BEAT=1 --top gmb_cor_seq @GOLD@/rtl/pkg/gmb_pkg.sv @GOLD@/rtl/cor/gmb_cor_pkg.sv @GOLD@/rtl/cor/gmb_cor_seq.sv
prep -top gmb_cor_seq
memory_map
opt_clean

[gate]
read_slang -G NUM_LINES=4 -G LOG2N_MAX=13 -G SAMPLES_PER_BEAT=1 --top gmb_cor_seq @GATE@/rtl/pkg/gmb_pkg.sv @GATE@/rtl/cor/gmb_cor_pkg.sv @GATE@/rtl/cor/gmb_cor_seq.sv
prep -top gmb_cor_seq
memory_map
opt_clean

[strategy sat]
use sat
depth 5
