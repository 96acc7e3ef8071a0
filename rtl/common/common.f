// Common wrappers
gmb_reset_sync.sv
gmb_ram_sp.sv
gmb_fifo.sv
