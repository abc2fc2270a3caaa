# Kladno-LDPC build, test and checks

include tools/tools.mk

BUILDS := default l8 l32 m6 m4
PYTHON ?= $(if $(wildcard build/venv/bin/python3),build/venv/bin/python3,python3)
TESTS ?=
SEED ?= 1
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 600
TEST_ARGS ?=

LINT_SOURCES = -F rtl/models.f -F rtl/build_$*.f -F rtl/checkers.f
VERILATOR_LINT = verilator --lint-only -Wall --assert --top-module kl_top
SLANG_LINT = slang --quiet --top kl_top -Weverything -Werror

LINT_VERILATOR := $(addprefix lint-verilator-,$(BUILDS))
LINT_SLANG := $(addprefix lint-slang-,$(BUILDS))

.PHONY: all test lint lint-stop lint-gf-tables elab synth synth-wide pnr netlist versions clean accuracy accuracy-split mutants formal coverage $(LINT_VERILATOR) $(LINT_SLANG) $(ELAB_BUILDS)

all: test lint elab

# tests
test:
	$(PYTHON) dv/run_tests.py --seed $(SEED) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) $(TEST_ARGS) $(TESTS)

# lint of every shipped build, checkers included, the stop of an illegal
# field limit at elaboration and the GF header's generated tables; the
# Verilator runs take minutes and slang seconds, so they are listed first
lint: $(LINT_VERILATOR) lint-stop $(LINT_SLANG) lint-gf-tables

LINT_STOP_MODULE = kl_build_gf_m_max_is_4_or_6_with_msg_w_6

# each pair is a build and the field limit forced on it
LINT_STOP_PAIRS = default:5 default:6 default:7 m6:5 m6:7
LINT_STOP := $(addprefix lint-stop-,$(subst :,-,$(LINT_STOP_PAIRS)))

.PHONY: $(LINT_STOP)

lint-stop: $(LINT_STOP)

$(LINT_STOP): lint-stop-%:
	@build=$(word 1,$(subst -, ,$*)); limit=$(word 2,$(subst -, ,$*)); \
	out=$$($(VERILATOR_LINT) lint/verilator.vlt -F rtl/models.f -F rtl/build_$$build.f \
	  -F rtl/checkers.f -GGF_M_MAX=$$limit 2>&1); \
	if echo "$$out" | grep -q '$(LINT_STOP_MODULE)'; then \
	  echo "lint-stop: GF_M_MAX = $$limit on the $$build build stops at elaboration"; \
	else \
	  echo "$$out" | tail -5; echo "lint-stop: GF_M_MAX = $$limit on the $$build build did not stop"; exit 1; \
	fi

# the generated inverse tables of the GF header against its polynomials
lint-gf-tables:
	$(PYTHON) rtl/common/kl_gf_inv.py --check

$(LINT_VERILATOR): lint-verilator-%:
	$(VERILATOR_LINT) lint/verilator.vlt $(LINT_SOURCES)

$(LINT_SLANG): lint-slang-%:
	$(SLANG_LINT) -F lint/slang.f $(LINT_SOURCES)

# chip rules over every shipped build
ELAB_BUILDS := $(addprefix elab-,$(BUILDS))

elab: $(ELAB_BUILDS)

$(ELAB_BUILDS): elab-%:
	$(ELAB) --build $* --out build/elab

# full-size synthesis and timing of one build, outside CI
SYNTH_BUILD ?= default

synth:
	$(SYNTH) --build $(SYNTH_BUILD) --out build/synth --threads $(SYNTH_THREADS)

# the wide-field build unit by unit, one lane table copy standing for the
# eight, because the whole build needs more memory than the machine has
WIDE_UNITS := kl_lane_tbl_pair kl_cnp kl_vnp kl_frontend kl_frontend_chan kl_profile_tbl \
  kl_encoder kl_output kl_iter_ctl kl_msgmem_perm
WIDE_LANES := kl_cnp_lane kl_vnp_lane

# The unit runs give every port a share of the period, so the lanes are also
# synthesized together with one lane table copy (syn/kl_syn_lanes.v), where
# their table lookups run from register to register as in the block. The
# lookup paths are named in syn/wide_together.paths.
WIDE_TOGETHER := kl_syn_lanes

synth-wide:
	@mkdir -p build/synth/wide
	@for unit in $(WIDE_UNITS) $(WIDE_LANES) $(WIDE_TOGETHER); do \
	  list=syn/wide_unit.f; \
	  case " $(WIDE_LANES) " in *" $$unit "*) list=syn/wide_lane.f ;; esac; \
	  case " $(WIDE_TOGETHER) " in *" $$unit "*) list=syn/wide_together.f ;; esac; \
	  $(SYNTH) --list $$list --top $$unit --out build/synth/wide/$$unit \
	    --threads $(SYNTH_THREADS) > build/synth/wide/$$unit.log 2>&1 || \
	    { tail -20 build/synth/wide/$$unit.log; echo "synth-wide: $$unit failed"; exit 1; }; \
	  sed -n "/^\(cells\|registers\|lane table copy\|.*slack\) /s/^/$$unit /p" \
	    build/synth/wide/$$unit/$$(basename $$list .f)/results.txt; \
	done

# layout of the reduced build and equivalence of the routed netlist, outside CI
pnr:
	$(PNR) --out build/layout --cores $(PNR_CORES)

# the reduced build's synthesized netlist runs one decode test and leaves
# reset with its control outputs known, outside CI
netlist:
	KL_PYTHON=$(PYTHON) $(NETLIST) --build l8 --out build/netlist --threads $(NETLIST_THREADS)

versions:
	@$(TOOL_VERSIONS)

clean:
	rm -rf build/tests build/elab build/synth build/layout build/netlist

# model accuracy against sum-product decoding, outside CI (about 15 minutes
# without the GF(32) and GF(64) sum-product curves, hours with them);
# ACCURACY_ARGS can name the profiles, as in --profiles gf32 gf64 --msg-w 6
ACCURACY_ARGS ?=
# the recipe runs in dv, so a relative interpreter path is made absolute
PYTHON_FROM_DV = $(if $(findstring /,$(PYTHON)),$(abspath $(PYTHON)),$(PYTHON))

accuracy:
	mkdir -p build/accuracy
	cd dv && OMP_NUM_THREADS=1 $(PYTHON_FROM_DV) -m accuracy.measure --jobs $(JOBS) $(ACCURACY_ARGS) --out ../build/accuracy/accuracy.rst

# loss of default by message width and phases and of gf16 by message width, each with its own sum-product curve
accuracy-split:
	mkdir -p build/accuracy/split
	cd dv && OMP_NUM_THREADS=1 $(PYTHON_FROM_DV) -m accuracy.split alphabet --jobs $(JOBS) --out ../build/accuracy/split/alphabet.txt
	cd dv && OMP_NUM_THREADS=1 $(PYTHON_FROM_DV) -m accuracy.split alphabet-gf16 --jobs $(JOBS) --out ../build/accuracy/split/alphabet-gf16.txt

# proofs at small sizes
formal:
	$(PYTHON) formal/run_proofs.py --jobs $(JOBS)

# line and branch coverage of the test list, 90% of each in every RTL file
coverage:
	$(PYTHON) dv/linecov/run_coverage.py --seed $(SEED) --jobs $(JOBS)

# planted faults, each run against its test on a copy of the RTL
mutants:
	$(PYTHON) dv/mutants/run.py --seed $(SEED) --jobs $(JOBS) --timeout $(TEST_TIMEOUT)
