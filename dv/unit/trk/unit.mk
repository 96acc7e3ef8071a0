# Pilot tracker unit testbench: compared with the reference model
UNIT_MODEL_trk = yes
