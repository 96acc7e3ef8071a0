# Flow hook after detailed routing: setup and hold repaired again on the
# extracted parasitics of the routed wires. The repairs before routing run on
# estimated wires, and hold at the fast corner can then end a few ps short on
# port paths (up to 29 ps seen). The hook routes what it changes again.
repair_routed_timing -hold_margin 5 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]
