# Detection accuracy against the floating-point model and exhaustive ML, outside CI
ACCURACY_DIR = $(BUILD)/accuracy
ACCURACY_SIM = $(ACCURACY_DIR)/obj/sim
ACCURACY_CMODEL = $(ACCURACY_DIR)/cmodel_driver
ACCURACY_JOBS ?= $(NPROC)
ACCURACY_MODULATIONS ?= qpsk,16qam,64qam,256qam
ACCURACY_ARGS ?=
ACCURACY_DEFINES = $(shell grep '^+define' rtl/build_$(DEFAULT_BUILD).f)
ACCURACY_CFLAGS = -O2 -std=gnu11 -fPIC -Idv/cmodel $(patsubst +define+%,-D%,$(ACCURACY_DEFINES))
ACCURACY_SV = $(shell grep -v '^[+-]' rtl/dh_mimo.f) $(shell grep -v '^-f' dv/accuracy/files.f) rtl/dh_assert.svh
ACCURACY_C = $(shell cat dv/accuracy/csrc.f)
ACCURACY_RUN = cd dv/py && $(PYTHON) accuracy.py
ABLATION_JOBS ?= 3
ABLATION_ARGS ?=

.PHONY: accuracy-harness accuracy-ser accuracy-ml accuracy-ser-cmodel accuracy-ml-cmodel accuracy-ablation

# Harness: the default build with the C model linked in over DPI
$(ACCURACY_SIM): $(ACCURACY_SV) $(ACCURACY_C) dv/accuracy/files.f dv/accuracy/csrc.f rtl/dh_mimo.f
	@command -v verilator >/dev/null || { echo "ERROR: verilator not found"; exit 1; }
	@mkdir -p $(ACCURACY_DIR)/c
	@for source in $(ACCURACY_C); do \
	  cc $(ACCURACY_CFLAGS) -I$$(verilator --getenv VERILATOR_ROOT)/include/vltstd -c $$source \
	    -o $(ACCURACY_DIR)/c/$$(basename $$source .c).o || exit 1; \
	done
	verilator --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique \
	  --top-module tb_accuracy -Mdir $(ACCURACY_DIR)/obj -o sim -j $(NPROC) -CFLAGS -O2 \
	  $(ACCURACY_DEFINES) +incdir+rtl -f dv/accuracy/files.f $(abspath $(ACCURACY_DIR))/c/*.o \
	  > $(ACCURACY_DIR)/build.log 2>&1 || { tail -n 30 $(ACCURACY_DIR)/build.log; exit 1; }

$(ACCURACY_CMODEL): dv/accuracy/dh_accuracy_cmodel.c dv/cmodel/dh_model.c dv/cmodel/dh_model.h
	@mkdir -p $(ACCURACY_DIR)
	cc $(ACCURACY_CFLAGS) -o $@ dv/accuracy/dh_accuracy_cmodel.c dv/cmodel/dh_model.c

accuracy-harness: $(ACCURACY_SIM)

accuracy-ser: $(ACCURACY_SIM)
	$(ACCURACY_RUN) ser --backend rtl --binary $(abspath $(ACCURACY_SIM)) --work $(abspath $(ACCURACY_DIR))/ser \
	  --jobs $(ACCURACY_JOBS) --modulations $(ACCURACY_MODULATIONS) $(ACCURACY_ARGS)

accuracy-ml: $(ACCURACY_SIM)
	$(ACCURACY_RUN) ml --backend rtl --binary $(abspath $(ACCURACY_SIM)) --work $(abspath $(ACCURACY_DIR))/ml \
	  --jobs $(ACCURACY_JOBS) $(ACCURACY_ARGS)

# The same measurements with the bit-exact C model in place of the RTL
accuracy-ser-cmodel: $(ACCURACY_CMODEL)
	$(ACCURACY_RUN) ser --backend cmodel --binary $(abspath $(ACCURACY_CMODEL)) \
	  --work $(abspath $(ACCURACY_DIR))/ser_cmodel --jobs $(ACCURACY_JOBS) --modulations $(ACCURACY_MODULATIONS) \
	  $(ACCURACY_ARGS)

accuracy-ml-cmodel: $(ACCURACY_CMODEL)
	$(ACCURACY_RUN) ml --backend cmodel --binary $(abspath $(ACCURACY_CMODEL)) \
	  --work $(abspath $(ACCURACY_DIR))/ml_cmodel --jobs $(ACCURACY_JOBS) $(ACCURACY_ARGS)

# R^H R against H^H H on nearly equal column pairs with zero noise, the full count of the cmodel bench's
# preproc_probe tests (which run the first 2,000 pairs of the same seed)
PROBE_DIR = $(BUILD)/probe
PROBE_PAIRS ?= 66667
PROBE_SEED ?= near_equal_columns
PROBE_BUILDS ?= 4x4 8x8
PROBE_C = dv/cmodel/dh_probe_main.c dv/cmodel/dh_probe.c dv/cmodel/dh_model.c

.PHONY: preproc-probe

preproc-probe:
	@mkdir -p $(PROBE_DIR); failed=""; \
	for build in $(PROBE_BUILDS); do \
	  defines=$$(grep '^+define' rtl/build_$$build.f | sed 's/^+define+/-D/'); \
	  cc -O2 -std=gnu11 -Idv/cmodel $$defines -o $(PROBE_DIR)/probe_$$build $(PROBE_C) -lm || exit 1; \
	  $(PROBE_DIR)/probe_$$build $(PROBE_SEED) $(PROBE_PAIRS) || failed="$$failed $$build"; \
	done; \
	if [ -n "$$failed" ]; then echo "ERROR: preprocessing probe failed on$$failed"; exit 1; fi

# 16-QAM gap to exhaustive ML of the floating-point model with search changes (dv/accuracy/results.rst)
accuracy-ablation:
	$(ACCURACY_RUN) ablation --work $(abspath $(ACCURACY_DIR))/ablation --jobs $(ABLATION_JOBS) $(ABLATION_ARGS)

# Channel estimator accuracy on the bit-exact estimator and detector models, outside CI
EST_ACCURACY_LIB = $(ACCURACY_DIR)/libdh_est_accuracy.so
EST_ACCURACY_JOBS ?= 3
EST_ACCURACY_ARGS ?=
EST_ACCURACY_SER_ARGS ?=
EST_ACCURACY_RUN = cd dv/py && $(PYTHON) est_accuracy.py
EST_ACCURACY_C = dv/accuracy/dh_est_accuracy.c dv/cmodel/dh_est_model.c dv/cmodel/dh_model.c

.PHONY: accuracy-est accuracy-est-mse accuracy-est-ser accuracy-est-sweep accuracy-est-quick

$(EST_ACCURACY_LIB): $(EST_ACCURACY_C) dv/cmodel/dh_est_model.h dv/cmodel/dh_model.h rtl/build_$(DEFAULT_BUILD).f
	@mkdir -p $(ACCURACY_DIR)
	cc $(ACCURACY_CFLAGS) -shared -o $@ $(EST_ACCURACY_C)

accuracy-est: accuracy-est-mse accuracy-est-ser

accuracy-est-mse: $(EST_ACCURACY_LIB)
	$(EST_ACCURACY_RUN) mse --library $(abspath $(EST_ACCURACY_LIB)) --jobs $(EST_ACCURACY_JOBS) $(EST_ACCURACY_ARGS)

accuracy-est-ser: $(EST_ACCURACY_LIB)
	$(EST_ACCURACY_RUN) ser --library $(abspath $(EST_ACCURACY_LIB)) --jobs $(EST_ACCURACY_JOBS) \
	  $(EST_ACCURACY_ARGS) $(EST_ACCURACY_SER_ARGS)

accuracy-est-sweep: $(EST_ACCURACY_LIB)
	$(EST_ACCURACY_RUN) sweep --library $(abspath $(EST_ACCURACY_LIB)) --jobs $(EST_ACCURACY_JOBS) $(EST_ACCURACY_ARGS)

# Smoke check: a few short packets, too few for the figures
accuracy-est-quick: $(EST_ACCURACY_LIB)
	$(EST_ACCURACY_RUN) mse --library $(abspath $(EST_ACCURACY_LIB)) --jobs $(EST_ACCURACY_JOBS) --packets 3
	$(EST_ACCURACY_RUN) ser --library $(abspath $(EST_ACCURACY_LIB)) --jobs $(EST_ACCURACY_JOBS) --packets 2 \
	  --symbols 40 --grid 20,22 --slope-off-snr 22 --slope-off-packets 1
