# Eigen-solver unit testbench: expected results come from the reference model
UNIT_MODEL_slv = yes
