# Time the asynchronous reset pins from the clock tree on
# Placement has buffered the reset net by now, so the recovery and removal
# checks are real. The later steps read the SDC that this step writes.
unset_path_exceptions -to [all_registers -async_pins]
