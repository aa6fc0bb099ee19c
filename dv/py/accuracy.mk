# ============================================================================
# accuracy.mk : accuracy study and probe, outside CI
# ============================================================================

ACCURACY_DIR := build/accuracy
ACCURACY_LIB := $(ACCURACY_DIR)/libalc_model.so
ACCURACY_ENV := OMP_NUM_THREADS=1 ALC_MODEL_LIB=$(ACCURACY_LIB)
ACCURACY_RUN := python3 -u dv/py/accuracy.py --jobs 2

.PHONY: accuracy accuracy-probe accuracy-lib

accuracy-lib:
	mkdir -p $(ACCURACY_DIR)
	gcc -std=c99 -O2 -fPIC -Wall -Wextra -pedantic -Werror -shared \
	  -o $(ACCURACY_LIB) \
	  dv/model/alc_model.c dv/model/alc_decode.c dv/model/alc_dpi.c

# Full study, about one hour on two processes
accuracy: accuracy-lib
	bash -o pipefail -c '$(ACCURACY_ENV) timeout 4200 $(ACCURACY_RUN) | tee $(ACCURACY_DIR)/accuracy.txt'

# Quick look with 6-bit inputs and fewer errors, never a pass
accuracy-probe: accuracy-lib
	bash -o pipefail -c '$(ACCURACY_ENV) timeout 1800 $(ACCURACY_RUN) --widths 6 --no-log-map \
	  --lsb6 0.375 --min-errors 30 --max-frames 8000 --budget 20 \
	  | tee $(ACCURACY_DIR)/accuracy_probe.txt'
