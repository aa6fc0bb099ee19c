# ============================================================================
# test.mk : bit-true model self-tests
# ============================================================================

.PHONY: test-model
test-model:
	mkdir -p build/model/dpi
	gcc -std=c99 -O2 -fPIC -Wall -Wextra -pedantic -Werror -shared \
	  -o build/model/libalc_model.so \
	  dv/model/alc_model.c dv/model/alc_decode.c dv/model/alc_dpi.c
	gcc -std=c99 -O2 -Wall -Wextra -pedantic -Werror \
	  -o build/model/alc_model_test \
	  dv/model/alc_model_test.c dv/model/alc_model.c dv/model/alc_decode.c
	timeout 120 build/model/alc_model_test
	timeout 300 python3 dv/py/float_check.py
	verilator --binary -j 2 --timing -Wall --top-module alc_dpi_tb \
	  -Mdir build/model/dpi -CFLAGS "-O2 -I$(CURDIR)/dv/model" \
	  dv/model/alc_dpi_pkg.sv dv/model/alc_dpi_tb.sv \
	  dv/model/alc_model.c dv/model/alc_decode.c dv/model/alc_dpi.c
	timeout 60 build/model/dpi/Valc_dpi_tb
	verilator --binary -j 2 -Wall --top-module alc_regs_tb \
	  -Mdir build/model/regs -CFLAGS "-O1" \
	  rtl/alc_lint.vlt rtl/alc_pkg.sv dv/model/alc_regs_tb.sv
	rm -f build/model/regs/package.txt build/model/regs/header.txt
	timeout 60 build/model/regs/Valc_regs_tb +OUT=build/model/regs/package.txt
	gcc -std=c99 -O2 -Wall -Wextra -pedantic -Werror -Isw \
	  -o build/model/regs/alc_regs_test dv/model/alc_regs_test.c
	build/model/regs/alc_regs_test > build/model/regs/header.txt
	@diff <(sort build/model/regs/package.txt) <(sort build/model/regs/header.txt) || \
	  { echo "FAIL sw/alc_regs.h: values differ from rtl/alc_pkg.sv (< package, > header)"; exit 1; }
	@echo "PASS sw/alc_regs.h: $$(wc -l < build/model/regs/header.txt) values match rtl/alc_pkg.sv"
