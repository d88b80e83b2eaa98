SYNTH_UNITS := pcs_rx mac_rx parse feed book trig risk ord pcs_tx host ts
PNR_BUILD   ?= large
PNR_UNIT    ?=
PNR_TARGET  ?= finish
PNR_JOBS    ?= 2
PNR_BLOCKS  ?=
NUM_CORES   ?= 4
GATE_JOBS   ?= 2
# fast by default, because ABC with the speed script takes many hours on the small build
GATE_ABC    ?= fast
GATE_INSTANCES ?=

.PHONY: synth pnr pnr-check pnr-report gate $(addprefix synth-,$(SYNTH_UNITS))

synth:
	TMPDIR=/tmp $(PYTHON) syn/synth.py --jobs 3

$(addprefix synth-,$(SYNTH_UNITS)): synth-%:
	TMPDIR=/tmp $(PYTHON) syn/synth.py --unit $*

# without PNR_UNIT, every block of syn/pnr_blocks.txt
pnr:
ifeq ($(PNR_UNIT),)
	TMPDIR=/tmp $(PYTHON) scripts/pnr_blocks.py --jobs $(PNR_JOBS) --cores $(NUM_CORES) \
	  --target $(PNR_TARGET) $(if $(PNR_BLOCKS),--blocks '$(PNR_BLOCKS)')
else
	TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD_DIR)/pnr DZH_BUILD=$(PNR_BUILD) DZH_UNIT=$(PNR_UNIT) \
	  NUM_CORES=$(NUM_CORES) $(PNR_TARGET)
endif

pnr-check:
	$(PYTHON) scripts/pnr_blocks.py --check

pnr-report:
	$(PYTHON) scripts/pnr_report.py

# gate-level simulation of the small build, outside CI
gate:
	TMPDIR=/tmp $(PYTHON) dv/gate/gate.py --jobs $(GATE_JOBS) --abc $(GATE_ABC) \
	  $(addprefix --instance ,$(GATE_INSTANCES))
