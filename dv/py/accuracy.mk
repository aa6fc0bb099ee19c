# ============================================================================
# accuracy.mk : early accuracy probe, outside CI
# ============================================================================

.PHONY: accuracy-probe
accuracy-probe:
	mkdir -p build/model
	gcc -std=c99 -O2 -fPIC -Wall -Wextra -pedantic -Werror -shared \
	  -o build/model/libalc_model.so \
	  dv/model/alc_model.c dv/model/alc_decode.c dv/model/alc_dpi.c
	bash -o pipefail -c 'OMP_NUM_THREADS=1 timeout 2400 python3 dv/py/accuracy.py --jobs 2 \
	  | tee build/model/accuracy.txt'
