# Dashoguz-PRML build and check targets

include tools/tools.mk

BUILDS      := large small
PYTHON      ?= python3
JOBS        ?= $(shell nproc)
SEED        ?= 1
COVERAGE    ?= 1
SV_FILES    := $(sort $(wildcard rtl/*.sv rtl/asap7/*.sv dv/tb/*.sv dv/tb/*.svh dv/formal/*.sv))

.PHONY: all lint test coverage elab formal mutants ci clean codegen detection detection-float \
        detection-noprediction detection-training detection-two-reader acquisition \
        acquisition-two-reader equalization equalization-two-reader tone-guard asperity-seeds \
        synth pnr throughput pnr-synth pnr-report equivalence gate-x gate-top sync-reads sync-defaults servo-defaults servo-wedges

all: lint elab test

# Lint both builds with Verilator and slang
lint:
	@for build in $(BUILDS); do \
	  echo "lint: verilator -Wall, $$build build"; \
	  verilator --lint-only -Wall dv/lint/waivers.vlt -F rtl/dsg_$$build.f --top-module dsg_top || exit 1; \
	  echo "lint: slang, $$build build"; \
	  slang -q -F rtl/dsg_$$build.f --top dsg_top || exit 1; \
	done
	@echo "lint: verible-verilog-format check of every RTL and testbench file"
	@bad=0; for file in $(SV_FILES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "lint: $$file is not formatted"; bad=1; }; \
	done; test $$bad = 0
	@echo "lint: clean"

# Run every registered test under both simulators, Verilator with coverage. Each
# test's vectors go into a fresh cache, which make mutants reads as well.
test:
	rm -rf build/vectors
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --seed $(SEED) $(if $(filter 1,$(COVERAGE)),--coverage)

# Merge the Verilator coverage of the last make test and judge it
coverage:
	$(PYTHON) dv/coverage/report.py

# Elaborate both builds and refuse latches, loops and bad drivers
elab:
	@for build in $(BUILDS); do \
	  echo "elab: $$build build"; \
	  $(call ELABORATE,rtl/dsg_$$build.f) || exit 1; \
	done
	@echo "elab: clean"

# Prove the properties with SymbiYosys
formal:
	TMPDIR=/tmp $(PYTHON) dv/formal/run_formal.py

# Prove the equivalent mutants, then run every mutant of the table against the
# test that should catch it
mutants:
	TMPDIR=/tmp $(PYTHON) dv/mutants/prove_equivalent.py --jobs 5 --timeout 2400
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS)

# Measure the detection target over 200 sectors (outside CI)
DETECTION_JOBS ?= 3
DETECTION_SEED ?= 93000
DETECTION    = $(PYTHON) dv/model/detection.py --sectors 200 --jobs $(DETECTION_JOBS) \
               --base-seed $(DETECTION_SEED)
detection:
	$(DETECTION) --models fixed,float

detection-float:
	$(DETECTION) --models float

detection-noprediction:
	$(DETECTION) --models noprediction,float

# Follow the running sets of both detector models through training and decode the first
# measured sectors on each set (outside CI)
detection-training:
	$(PYTHON) dv/model/det_training.py --base-seed $(DETECTION_SEED) --jobs $(DETECTION_JOBS)

# Compare both readers combined with each reader alone over the same 200 sectors of the
# three-track channel, in fixed and floating point (outside CI)
detection-two-reader:
	$(DETECTION) --two-reader

# Sweep acquisition over phase and gain error (outside CI); ACQUISITION_FLAGS=--pr4 keeps the
# default zone's PR4 taps
ACQUISITION_FLAGS ?=
acquisition:
	$(PYTHON) dv/model/acq_sweep.py build/acquisition $(ACQUISITION_FLAGS)

# Sweep acquisition with both readers combined over rd_delay 0, 8 and 15, 32 phases and every
# pair of -6 and +6 dB gain errors, in the closed-loop model (outside CI)
ACQUISITION_JOBS ?= 3
acquisition-two-reader:
	$(PYTHON) dv/model/acq_sweep.py build/acquisition_two_reader --two-reader \
	  --jobs $(ACQUISITION_JOBS)

# Count the reads that miss SM1, miss both marks or place the data field wrongly, 1,000 of
# each build in the model at 21 dB (outside CI)
SYNC_READS_JOBS ?= 3
sync-reads:
	$(PYTHON) dv/model/sync_reads.py --reads 1000 --jobs $(SYNC_READS_JOBS)

# Choose the default sync marks, margin and window and write dv/model/sync_defaults.py
# (outside CI)
sync-defaults:
	$(PYTHON) dv/model/mark_false_match.py --jobs $(SYNC_READS_JOBS)

# Count the reads that lock and the mark that frames each, 500 reads of each build at every
# preamble_len from 64 to 200 bits in steps of 8, in the model at 21 dB (outside CI)
LOCK_RATE_JOBS ?= 2
.PHONY: lock-rate
lock-rate:
	$(PYTHON) dv/model/lock_rate.py --reads 500 --lengths 64:200:8 --jobs $(LOCK_RATE_JOBS)

# Measure the start window after a noisy erased gap, 500 reads a build and SNR (outside CI)
ERASED_GAP_NOISE_JOBS ?= 3
.PHONY: erased-gap-noise
erased-gap-noise:
	$(PYTHON) dv/model/erased_gap_noise.py --reads 500 --jobs $(ERASED_GAP_NOISE_JOBS)

# Choose the default SAM, its length, tolerance and window and srv_weak, and write
# dv/model/srv_defaults.py (outside CI)
SERVO_DEFAULTS_JOBS ?= 3
servo-defaults:
	$(PYTHON) dv/model/srv_sam_choice.py --jobs $(SERVO_DEFAULTS_JOBS)

# Decode 1,000 servo wedges of each build in the model at 21 dB, spread over 4, 16/3, 8 and
# 16 samples per servo bit and across the track, and measure the position error on the
# centre line (outside CI)
SERVO_WEDGES_JOBS ?= 2
servo-wedges:
	$(PYTHON) dv/model/srv_wedges.py --wedges 1000 --jobs $(SERVO_WEDGES_JOBS)

# Replay the throughput cases through dsg_top at full length and print each
# figure against its requirement (outside CI)
THROUGHPUT_SIM ?= sim
throughput:
	$(PYTHON) dv/run_throughput.py --sim $(THROUGHPUT_SIM) --jobs 3

# Measure converged equalizer MSE against the Wiener optimum
equalization:
	$(PYTHON) dv/model/eq_target.py build/eq_target

# Measure converged MSE of both readers combined against the two-input Wiener optimum, in
# the closed-loop model (outside CI)
equalization-two-reader:
	$(PYTHON) dv/model/eq_target.py --two-reader

# Measure the tone guard's hold fraction on 20 random sectors of each build at
# 21 dB (outside CI)
TONE_GUARD_JOBS ?= 3
tone-guard:
	$(PYTHON) dv/model/tone_guard.py --sectors 20 --snr 21 --jobs $(TONE_GUARD_JOBS)

# Run the five asperity reads of top_asperity_21db on other waveforms in the model
# alone (outside CI)
ASPERITY_SEED ?= 9600
asperity-seeds:
	$(PYTHON) dv/model/asperity_21db_vectors.py build/asperity_$(ASPERITY_SEED) \
	  --seed $(ASPERITY_SEED) --model-only

# Sign-off runs, each BUILD:UNIT, where UNIT may name a reduced size such as
# dsg_det+engines=2 (outside CI). The detector is taken at two engines and by
# its set, because the whole of it is too large to lay out flat. dsg_front
# holds the glue between the readers and the loops (dsg_rd_ctl, dsg_rd_delay
# and the role selection), whose ports pass logic from one unit to the next,
# and the gate synchronizer at the width that the top gives it, so these are
# laid out inside it. The runs are listed largest first, so that parallel jobs
# end close together.
PNR_LARGE ?= dsg_det+engines=2 dsg_ldpc dsg_front dsg_sbuf dsg_eq dsg_det_set dsg_wr dsg_acq \
             dsg_srv dsg_regs dsg_tim dsg_fmt dsg_dfe dsg_agc_sec dsg_agc dsg_tone_corr \
             dsg_reset_bridge
PNR_SMALL ?= dsg_det+engines=2 dsg_ldpc dsg_front dsg_sbuf dsg_eq dsg_det_set dsg_wr dsg_acq \
             dsg_srv dsg_regs dsg_tim dsg_fmt dsg_dfe dsg_agc dsg_tone_corr dsg_reset_bridge
PNR_RUNS  ?= $(addprefix large:,$(PNR_LARGE)) $(addprefix small:,$(PNR_SMALL))
PNR_CORES ?= 2
PNR_JOBS  ?= $(shell jobs=$$(( $$(nproc) / $(PNR_CORES) )); [ $$jobs -gt 4 ] && jobs=4; \
               [ $$jobs -lt 1 ] && jobs=1; echo $$jobs)
PNR_GATE  ?= $(BUILDS)
PNR_INDEXES := $(shell seq 1 $(words $(PNR_RUNS)))
RUN_BUILD  = $${run%%:*}
RUN_UNIT   = $${run\#*:}

# Synthesize both builds: the top, the whole detector and every sign-off run
# (outside CI)
synth:
	$(call SYNTHESIZE,large dsg_top dsg_det $(PNR_LARGE))
	$(call SYNTHESIZE,small dsg_top dsg_det $(PNR_SMALL))

# Synthesize each sign-off run alone. Every run is taken, and the target fails
# at the end if a run stopped or its build's summary failed, so that a unit
# that misses the estimate still reaches layout under make -k.
pnr-synth:
	@failed=""; for run in $(PNR_RUNS); do \
	  $(call SYNTHESIZE,$(RUN_BUILD) $(RUN_UNIT)) || failed="$$failed $$run"; \
	done; \
	echo "pnr-synth: synthesis or the summary of its build failed after:$${failed:- none}"; test -z "$$failed"

# Sign off every run and both tops (outside CI). Each run is synthesized
# unless make synth left a netlist newer than every source, laid out, checked
# against the clock at both corners and proved equal to its RTL, PNR_JOBS runs
# at a time on PNR_CORES threads each. Both dsg_top netlists then leave reset
# from X and run a wedge and a sector. The target fails if any step fails.
pnr:
	@rm -rf build/pnr; mkdir -p build/pnr
	@echo "pnr: $(words $(PNR_RUNS)) runs, $(PNR_JOBS) at a time on $(PNR_CORES) threads each"
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-run-,$(PNR_INDEXES)) || true
	@$(PYTHON) syn/layout/signoff_summary.py $(PNR_RUNS) | tee build/pnr/signoff.txt || true
	@for build in $(PNR_GATE); do \
	  echo "pnr: dsg_top ($$build) netlist from X and with a wedge and a sector, log in build/pnr/gate_$$build.log"; \
	  $(MAKE) --no-print-directory pnr-gate-$$build > build/pnr/gate_$$build.log 2>&1 \
	    && echo pass > build/pnr/gate_$$build.status || echo failed > build/pnr/gate_$$build.status; \
	done
	@$(PYTHON) syn/layout/pnr_result.py $(PNR_GATE) -- $(PNR_RUNS)

# One sign-off run, by its place in PNR_RUNS. The flow's own make must not
# inherit the job server and -k of this one.
pnr-run-%:
	@run=$(word $*,$(PNR_RUNS)); log=build/pnr/$*.log; start=$$(date +%s); \
	echo "pnr: $$run started, log in $$log"; \
	step=synthesis; \
	{ $(PYTHON) syn/netlist_current.py $(RUN_UNIT) $(RUN_BUILD) \
	    || $(call SYNTHESIZE,$(RUN_BUILD) $(RUN_UNIT)) \
	    || $(PYTHON) syn/netlist_current.py $(RUN_UNIT) $(RUN_BUILD); } > $$log 2>&1 \
	&& step=layout && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL NUM_CORES=$(PNR_CORES) \
	     $(call LAYOUT,$(RUN_UNIT),$(RUN_BUILD)) >> $$log 2>&1 \
	&& step=sign-off && $(PYTHON) syn/layout/signoff_summary.py $$run >> $$log 2>&1 \
	&& step=proof && $(call PROVE_ROUTED,$(RUN_UNIT),$(RUN_BUILD)) >> $$log 2>&1 \
	&& step=pass; \
	echo $$step > build/pnr/$*.status; \
	if [ $$step = pass ]; then \
	  echo "pnr: $$run met at both corners and proved equal in $$(( $$(date +%s) - start )) s"; \
	else \
	  echo "pnr: $$run FAILED at $$step after $$(( $$(date +%s) - start )) s, see $$log"; \
	fi

# Gate-level runs of one build's top netlist, synthesized first unless current
pnr-gate-%:
	$(PYTHON) syn/netlist_current.py dsg_top $* || $(call SYNTHESIZE,$* dsg_top) \
	  || $(PYTHON) syn/netlist_current.py dsg_top $*
	$(MAKE) --no-print-directory gate-x GATE_BUILD=$*
	$(MAKE) --no-print-directory gate-top GATE_BUILD=$*

# Print routing, DRC and slack of each laid-out run at 450 MHz
pnr-report:
	$(PYTHON) syn/layout/signoff_summary.py $(PNR_RUNS)

# Prove each routed run equal to its RTL, macros at their pins
equivalence:
	@failed=0; for run in $(PNR_RUNS); do \
	  $(call PROVE_ROUTED,$(RUN_UNIT),$(RUN_BUILD)) || failed=$$((failed + 1)); \
	done; \
	echo "equivalence: $$failed of $(words $(PNR_RUNS)) runs not proved"; test $$failed = 0

# Simulate a synthesized netlist from X with the cell models and fail on any
# listed output that is unknown after reset, by default the top of the build
# that GATE_BUILD names, small unless set (outside CI)
GATE_BUILD   ?= small
GATE_NETLIST ?= build/syn/$(GATE_BUILD)/dsg_top/dsg_top.v
GATE_TOP     ?= dsg_top
GATE_OUTPUTS ?= fe_phase,fe_gain,fe_pole,wd_valid,wd_nrz,wd_precomp,s_axis_tready,m_axis_tvalid,m_axis_tlast,pready,pslverr,irq,srv_valid
gate-x:
	$(call GATE_SIM,x $(GATE_NETLIST) $(GATE_TOP) build/gate/x_$(GATE_TOP)_$(GATE_BUILD) $(GATE_OUTPUTS))

# Run one servo wedge and one sector of one build through tb_top on its top
# netlist, beside an RTL shadow (outside CI)
GATE_TOP_RUN  = build/gate/top_wedge$(if $(filter small,$(GATE_BUILD)),_small)
gate-top:
	$(PYTHON) dv/gate/wedge_sector_vectors.py $(GATE_TOP_RUN)/vec --build $(GATE_BUILD)
	GATE_BUILD=$(GATE_BUILD) $(call GATE_SIM,top $(GATE_NETLIST) $(GATE_TOP_RUN) $(GATE_TOP_RUN)/vec)

# Check that the generated code table matches its generator
codegen:
	$(PYTHON) rtl/dsg_code_gen.py --check

# Run every check in turn and print the time of each
CI_STAGES := lint elab test coverage formal mutants
ci:
	@for stage in $(CI_STAGES); do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$stage || exit 1; \
	  echo "ci: $$stage took $$(( $$(date +%s) - start )) s"; \
	done

clean:
	rm -rf build
