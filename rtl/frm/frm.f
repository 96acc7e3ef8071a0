// Framer: timing stage, then the buffer
-F frm_front.f
gmb_frm_buffer_pkg.sv
gmb_frm_buffer_write.sv
gmb_frm_buffer_queue.sv
gmb_frm_buffer_read.sv
gmb_frm_buffer_ref.sv
gmb_frm_buffer.sv
