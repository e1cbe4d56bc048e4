# Caroni-LDPC build and test targets

BUILD ?= build
SEED ?= 1

.PHONY: ci lint test elab formal model mutants mutants-ci montecarlo vectors soak coverage synth pnr gls clean

ci:
	@scripts/ci.sh $(BUILD) $(SEED)

lint:
	@scripts/lint.sh $(BUILD)

vectors:
	@python3 dv/model/gen_core_vectors.py --out $(BUILD)/vectors

test:
	@scripts/run_tests.sh $(BUILD) $(SEED)

elab:
	@scripts/elab.sh $(BUILD)

formal:
	@dv/formal/run.sh $(BUILD)/formal

model:
	@dv/murphi/run.sh $(BUILD)/murphi

montecarlo:
	@python3 dv/model/montecarlo.py --out $(BUILD)/montecarlo.txt

soak:
	@scripts/soak.sh $(SOAK_SEEDS)

coverage:
	@scripts/coverage.sh $(BUILD) $(SEED)

mutants:
	@scripts/mutants.sh $(BUILD)/mutants $(UNITS)

mutants-ci:
	@scripts/mutants.sh --ci $(BUILD)/mutants $(UNITS)

synth:
	@syn/run_synth.sh $(BUILD)/synth

pnr:
	@syn/run_pnr.sh $(BUILD)/pnr

gls:
	@syn/run_gls.sh $(BUILD)/gls

clean:
	rm -rf $(BUILD)
