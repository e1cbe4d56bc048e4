# Caroni-LDPC build and test targets

BUILD ?= build
SEED ?= 1

.PHONY: ci lint test elab elab-all formal model mutants montecarlo vectors synth pnr clean

ci:
	@rm -f $(BUILD)/results/*.txt
	-@$(MAKE) --no-print-directory lint
	-@$(MAKE) --no-print-directory test
	-@$(MAKE) --no-print-directory elab
	@scripts/summary.sh $(BUILD)/results

lint:
	@scripts/lint.sh $(BUILD)

vectors:
	@python3 dv/model/gen_core_vectors.py --out $(BUILD)/vectors

test:
	@scripts/run_tests.sh $(BUILD) $(SEED)

elab:
	@scripts/elab.sh $(BUILD)

elab-all:
	@ELAB_BUILDS="default no_encoder no_arq no_stats" scripts/elab.sh $(BUILD)

formal:
	@dv/formal/run.sh $(BUILD)/formal

model:
	@dv/murphi/run.sh $(BUILD)/murphi

montecarlo:
	@python3 dv/model/montecarlo.py --out $(BUILD)/montecarlo.txt

mutants:
	@scripts/mutants.sh $(BUILD)/mutants $(UNITS)

synth:
	@syn/run_synth.sh $(BUILD)/synth

pnr:
	@syn/run_pnr.sh $(BUILD)/pnr

clean:
	rm -rf $(BUILD)
