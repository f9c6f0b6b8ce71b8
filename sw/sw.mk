# Register header checks

TESTS += regs_header regs_header_cc

test-regs_header:
	@$(PYTHON) sw/check_regs.py rtl/tk_defs.vh sw/include/tk_regs.h

test-regs_header_cc:
	@mkdir -p $(BUILD)/sw
	@echo "compiling the register header with -Wall -Werror"
	@printf '#include "tk_regs.h"\nint main(void) { return (int)(TK_REG_TILE_MAP(95) != 0x16FCu); }\n' > $(BUILD)/sw/use_regs.c
	@cc -std=c99 -Wall -Wextra -Werror -pedantic -Isw/include -o $(BUILD)/sw/use_regs $(BUILD)/sw/use_regs.c
	@$(BUILD)/sw/use_regs && echo "PASS regs_header_cc" || (echo "FAIL regs_header_cc: TILE_MAP(95) offset"; exit 1)
