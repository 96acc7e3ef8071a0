# Vectoring control unit testbench: the register header must also build as
# strict ISO C before the testbench's library links it.
$(BUILD)/unit/vec_ctl/header.ok: $(ROOT)/sw/gmb_vec_regs.h $(ROOT)/dv/unit/vec_ctl/tb_vec_ctl_header.c
	@mkdir -p $(@D)
	gcc -std=c99 -Wall -Wextra -pedantic -Werror -fsyntax-only $(ROOT)/dv/unit/vec_ctl/tb_vec_ctl_header.c
	@touch $@

$(BUILD)/unit/vec_ctl/libunit.so: | $(BUILD)/unit/vec_ctl/header.ok
