# FAULT CAMPAIGN
# A build of its own with the flip module bound in and no checkers, since a
# checker would stop on the very state that a flip makes. Each run closes with
# "faults: N passed, N failed", and a run that stops before that line counts
# as one failure.

# FAULTS_SET=control flips the registers of the sequencer, the DMA's command
# and realignment paths, the ring manager and the fault manager, and prints its
# figures apart from the requirement's. FAULTS_SECONDS stops a run after the
# flips started within that wall time, which are a prefix of the seed's list.

FAULTS_DIR        := dv/faults
FAULTS_BUILD      := $(BUILD)/faults
FAULTS_SIM        := $(FAULTS_BUILD)/obj/Vozp_pka
FAULTS_SET        ?= default
ifeq ($(FAULTS_SET),control)
FAULTS_SEED       ?= kestrel
FAULTS_FLIPS      ?= 2000
endif
FAULTS_SEED       ?= merlin
FAULTS_FLIPS      ?= 10000
FAULTS_SECONDS    ?= 0
FAULTS_LOG        := $(FAULTS_BUILD)/campaign$(if $(filter control,$(FAULTS_SET)),_control).log
FAULTS_TEST_SEED  ?= harrier
FAULTS_TEST_FLIPS ?= 120
FAULTS_JOBS       ?= 2
FAULTS_TEST_ARGS  ?= --smin 8 --smax 8 --xbits 16
FAULTS_SV         := $(FAULTS_DIR)/ozp_flip_inject.sv $(FAULTS_DIR)/ozp_flip_binds.sv
FAULTS_SRCS       := $(FAULTS_DIR)/campaign.cpp \
                     $(addprefix dv/tb/,axi_mem.cpp axil_drv.cpp bench.cpp bignum.cpp keys.cpp model.cpp ref_openssl.cpp)
FAULTS_VFLAGS     := --cc --exe --build --top-module ozp_pka -f $(RTL_F) -O2 \
                     --x-assign unique --x-initial unique --build-jobs 2 -Wno-fatal \
                     -Mdir $(FAULTS_BUILD)/obj -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_SLOW=-O0 \
                     -MAKEFLAGS OPT_GLOBAL=-O2 -CFLAGS "-std=c++17 -pthread -I$(CURDIR)/dv/tb" \
                     -LDFLAGS "-lcrypto -pthread"

TEST_TARGETS += test-faults

.PHONY: faults test-faults faults-build

$(FAULTS_SIM): $(FAULTS_SV) $(FAULTS_SRCS) $(wildcard dv/tb/*.h) $(wildcard rtl/*.v rtl/*.vh rtl/*.f rtl/*/*.v)
	@mkdir -p $(FAULTS_BUILD)/obj
	$(VERILATOR) $(FAULTS_VFLAGS) $(FAULTS_SV) $(addprefix $(CURDIR)/,$(FAULTS_SRCS)) \
	  > $(FAULTS_BUILD)/build.log 2>&1 || { tail -40 $(FAULTS_BUILD)/build.log; exit 1; }

faults-build: $(FAULTS_SIM)

# FAULTS_RUN seed flips log arguments
define FAULTS_RUN
	@$(MAKE) --no-print-directory faults-build || { echo "faults: 0 passed, 1 failed"; exit 1; }
	@$(FAULTS_SIM) --seed $(1) --flips $(2) --jobs $(FAULTS_JOBS) $(4) | tee $(3); \
	grep -q '^faults: [0-9]* passed, [0-9]* failed$$' $(3) || { echo "faults: 0 passed, 1 failed"; exit 1; }; \
	grep -q '^faults: [0-9]* passed, 0 failed$$' $(3)
endef

test-faults:
	$(call FAULTS_RUN,$(FAULTS_TEST_SEED),$(FAULTS_TEST_FLIPS),$(FAULTS_BUILD)/test.log,$(FAULTS_TEST_ARGS))

faults:
	$(call FAULTS_RUN,$(FAULTS_SEED),$(FAULTS_FLIPS),$(FAULTS_LOG),--set $(FAULTS_SET) --seconds $(FAULTS_SECONDS))
