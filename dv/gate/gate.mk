GATE_BUILD   := $(BUILD)/gate
GATE_NETLIST := $(BUILD)/synth/ozp_pka_NUM_PE2/netlist.v
GATE_CELLS   := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v))
GATE_MODELS  := $(wildcard rtl/models/*.v)
GATE_SRCS    := dv/gate/gate_jobs.cpp $(addprefix $(TB_DIR)/,cases.cpp model.cpp bignum.cpp ref_openssl.cpp keys.cpp)

.PHONY: gate

$(GATE_NETLIST): $(wildcard rtl/*.v rtl/*.vh rtl/*.f)
	$(MAKE) --no-print-directory synth SYNTH_PARAMS="NUM_PE=2"

$(GATE_BUILD)/gate_jobs: $(GATE_SRCS) $(TB_HDRS)
	@mkdir -p $(GATE_BUILD)
	$(TB_CXX) $(TB_CXXFLAGS) -I$(TB_DIR) -o $@ $(GATE_SRCS) -lcrypto

# The cell models start every flop at X, so the run also shows that reset
# alone makes the control outputs known.
gate: $(GATE_NETLIST) $(GATE_BUILD)/gate_jobs
	@test -n "$(GATE_CELLS)" || { echo "gate: no ASAP7 cell models under $(FLOW_HOME)"; exit 1; }
	$(GATE_BUILD)/gate_jobs dv/tests/cases/gate.list $(GATE_BUILD)
	iverilog -g2005 -o $(GATE_BUILD)/tb_gate -I $(GATE_BUILD) dv/gate/tb_gate.v $(GATE_NETLIST) $(GATE_MODELS) $(GATE_CELLS)
	cd $(GATE_BUILD) && vvp -n tb_gate | tee gate.log
	@grep -q "^gate: passed" $(GATE_BUILD)/gate.log
