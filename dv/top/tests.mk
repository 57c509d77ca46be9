# ============================================================================
# tests.mk
# Top-level tests of utm_top on every build
# ============================================================================

# Each target runs the tests of one module that its filter selects, on one
# build. UTM_GEOMETRY is what the build's GEOMETRY register must read.

# ----------------------------------------------------------------------------
# Reference model self-tests
# ----------------------------------------------------------------------------

TESTS += test-top-model
.PHONY: test-top-model
test-top-model:
	@mkdir -p $(BUILD)/test/top-model
	cd dv/model && $(PYTHON) -m unittest -v test_utm_model \
	  > $(CURDIR)/$(BUILD)/test/top-model/sim.log 2>&1; \
	  echo $$? > $(CURDIR)/$(BUILD)/test/top-model/sim.rc
	@$(PYTHON) tools/check_results.py $(BUILD)/test/top-model

# ----------------------------------------------------------------------------
# Measurement build: D = 8, LEVELS = 4, CACHE_BLOCKS = 4
# ----------------------------------------------------------------------------

$(eval $(call cocotb_test,top-measure-directed,utm_top,dv/top,test_top,dv/top/sim_measure.f,,))
test-top-measure-directed: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-directed: export COCOTB_TEST_FILTER = RegisterMap|QuietBeforeEnable|Statuses|ExpiryOrder|LongDurations|TickWrap|RingToQuota|RingRegisters|Interrupts

$(eval $(call cocotb_test,top-measure-races,utm_top,dv/top,test_top,dv/top/sim_measure.f,,))
test-top-measure-races: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-races: export COCOTB_TEST_FILTER = StopAtExpiry|FailedInserts|RestartRaise|ResetInTraffic

$(eval $(call cocotb_test,top-measure-random,utm_top,dv/top,test_top,dv/top/sim_measure.f,,))
test-top-measure-random: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-random: export COCOTB_TEST_FILTER = RandomTraffic|RandomBackpressure

# RandomBackpressure at seed 13, where an event is written later than the
# specification's lateness bound allows. The seed is fixed around the rule.
BACKPRESSURE_SEED := $(SEED)
override SEED := 13
$(eval $(call cocotb_test,top-measure-backpressure-13,utm_top,dv/top,test_top,dv/top/sim_measure.f,,))
override SEED := $(BACKPRESSURE_SEED)
test-top-measure-backpressure-13: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-backpressure-13: export COCOTB_TEST_FILTER = RandomBackpressure

$(eval $(call cocotb_test,top-measure-perf,utm_top,dv/top,test_perf,dv/top/sim_measure.f,,))
test-top-measure-perf: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-perf: export COCOTB_TEST_FILTER = ThroughputHits|RandomHandles

$(eval $(call cocotb_test,top-measure-latency,utm_top,dv/top,test_perf,dv/top/sim_measure.f,,))
test-top-measure-latency: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-latency: export COCOTB_TEST_FILTER = StartLatency

$(eval $(call cocotb_test,top-measure-burst,utm_top,dv/top,test_perf,dv/top/sim_measure.f,,))
test-top-measure-burst: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-burst: export COCOTB_TEST_FILTER = FillAndBurst

$(eval $(call cocotb_test,top-measure-flush,utm_top,dv/top,test_perf,dv/top/sim_measure.f,,))
test-top-measure-flush: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-flush: export COCOTB_TEST_FILTER = FlushCost

$(eval $(call cocotb_test,top-measure-faults,utm_top,dv/top,test_faults,dv/top/sim_measure.f,,))
test-top-measure-faults: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-faults: export COCOTB_TEST_FILTER = FillErrorLoad|FillDecerr|FenceClearCases|FenceReserved|WritebackError|FenceAfterClear|ResetInFenceClear|RingWriteErrors

$(eval $(call cocotb_test,top-measure-sweep,utm_top,dv/top,test_faults,dv/top/sim_measure.f,,))
test-top-measure-sweep: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-sweep: export COCOTB_TEST_FILTER = FlushUnderTraffic|FlushExpiryRace|FlushReenable|RebuildUnderTraffic|SweepRefusals|ResetMidWalk|FlushFenced

$(eval $(call cocotb_test,top-measure-order,utm_top,dv/top,test_faults,dv/top/sim_measure.f,,))
test-top-measure-order: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-order: export COCOTB_TEST_FILTER = CrossPortHandles|ProducerBound|NowWriteInFlight

# ----------------------------------------------------------------------------
# Protocol model counterexamples and expiry review cases
# ----------------------------------------------------------------------------

$(eval $(call cocotb_test,top-measure-models,utm_top,dv/top,test_models,dv/top/sim_measure.f,,))
test-top-measure-models: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-models: export COCOTB_TEST_FILTER = StopRetryAtExpiry|ZeroDurationAtTick|RestartAtMissedPop

$(eval $(call cocotb_test,top-measure-expiry-review,utm_top,dv/top,test_models,dv/top/sim_measure.f,,))
test-top-measure-expiry-review: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-expiry-review: export COCOTB_TEST_FILTER = ExpiryUnderCommandMisses|StopOfPrefetchedBlock|ExpireFillError

$(eval $(call cocotb_test,top-d4l2-models,utm_top,dv/top,test_models,dv/top/sim_d4l2.f,,))
test-top-d4l2-models: export UTM_GEOMETRY = 4,2,8,64,64
test-top-d4l2-models: export COCOTB_TEST_FILTER = ZeroDurationAtTick

# ----------------------------------------------------------------------------
# Other builds
# ----------------------------------------------------------------------------

$(eval $(call cocotb_test,top-default,utm_top,dv/top,test_top,dv/top/sim_default.f,,))
test-top-default: export UTM_GEOMETRY = 32,4,8,64,64
test-top-default: export COCOTB_TEST_FILTER = Smoke

$(eval $(call cocotb_test,top-default-faults,utm_top,dv/top,test_faults,dv/top/sim_default.f,,))
test-top-default-faults: export UTM_GEOMETRY = 32,4,8,64,64
test-top-default-faults: export COCOTB_TEST_FILTER = RingWriteErrors|FlushExpiryRace|FlushReenable|SweepRefusals|NowWriteInFlight|FillErrorLoad

$(eval $(call cocotb_test,top-d64l3-faults,utm_top,dv/top,test_faults,dv/top/sim_d64l3.f,,))
test-top-d64l3-faults: export UTM_GEOMETRY = 64,3,8,64,64
test-top-d64l3-faults: export COCOTB_TEST_FILTER = RingWriteErrors|FlushExpiryRace|FlushReenable|SweepRefusals|NowWriteInFlight|FillErrorLoad

$(eval $(call cocotb_test,top-default-sweep,utm_top,dv/top,test_faults,dv/top/sim_default.f,,))
test-top-default-sweep: export UTM_GEOMETRY = 32,4,8,64,64
test-top-default-sweep: export COCOTB_TEST_FILTER = FlushUnderTraffic|RebuildUnderTraffic|ResetMidWalk|CrossPortHandles|ProducerBound

$(eval $(call cocotb_test,top-d64l3-sweep,utm_top,dv/top,test_faults,dv/top/sim_d64l3.f,,))
test-top-d64l3-sweep: export UTM_GEOMETRY = 64,3,8,64,64
test-top-d64l3-sweep: export COCOTB_TEST_FILTER = FlushUnderTraffic|RebuildUnderTraffic|ResetMidWalk|CrossPortHandles|ProducerBound

$(eval $(call cocotb_test,top-d4l2,utm_top,dv/top,test_top,dv/top/sim_d4l2.f,,))
test-top-d4l2: export UTM_GEOMETRY = 4,2,8,64,64
test-top-d4l2: export COCOTB_TEST_FILTER = Statuses|FullOccupancy|StaleAfterReuse|RandomTraffic|FailedInserts|TickWrap|QuotaRace|TickRestart|ConsumerIndexBits

# One slot reused until its generation wraps, in a target of its own
# because its 4,098 rounds take several times as long as the rest of top-d4l2
$(eval $(call cocotb_test,top-d4l2-generation,utm_top,dv/top,test_top,dv/top/sim_d4l2.f,,))
test-top-d4l2-generation: export UTM_GEOMETRY = 4,2,8,64,64
test-top-d4l2-generation: export COCOTB_TEST_FILTER = GenerationWrap

$(eval $(call cocotb_test,top-d4l2-faults,utm_top,dv/top,test_faults,dv/top/sim_d4l2.f,,))
test-top-d4l2-faults: export UTM_GEOMETRY = 4,2,8,64,64
test-top-d4l2-faults: export COCOTB_TEST_FILTER = FullFenced|NowWriteInFlight|FlushExpiryRace

$(eval $(call cocotb_test,top-d64l3,utm_top,dv/top,test_top,dv/top/sim_d64l3.f,,))
test-top-d64l3: export UTM_GEOMETRY = 64,3,8,64,64
test-top-d64l3: export COCOTB_TEST_FILTER = Smoke|ExpiryOrder

$(eval $(call cocotb_test,top-p1o1,utm_top,dv/top,test_top,dv/top/sim_p1o1.f,,))
test-top-p1o1: export UTM_GEOMETRY = 32,4,1,1,64
test-top-p1o1: export COCOTB_TEST_FILTER = Statuses|RingToQuota|RandomTraffic

# ----------------------------------------------------------------------------
# Expiry against misses, fences, flushes, resets and load
# ----------------------------------------------------------------------------

$(eval $(call cocotb_test,top-measure-expiry,utm_top,dv/top,test_expiry,dv/top/sim_measure.f,,))
test-top-measure-expiry: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-expiry: export COCOTB_TEST_FILTER = BurstMisses|ParkedExpireFillError|StartIntoParkedExpire|PrefetchMovedOut

$(eval $(call cocotb_test,top-measure-expiry-races,utm_top,dv/top,test_expiry,dv/top/sim_measure.f,,))
test-top-measure-expiry-races: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-expiry-races: export COCOTB_TEST_FILTER = FlushParkedExpire|FenceClearParkedExpire|ResetParkedExpires|GateFullStart

$(eval $(call cocotb_test,top-measure-gate,utm_top,dv/top,test_expiry,dv/top/sim_measure.f,,))
test-top-measure-gate: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-gate: export COCOTB_TEST_FILTER = GateSweepAtTick

$(eval $(call cocotb_test,top-measure-expiry-load,utm_top,dv/top,test_expiry,dv/top/sim_measure.f,,))
test-top-measure-expiry-load: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-expiry-load: export COCOTB_TEST_FILTER = SaturationTimeliness

$(eval $(call cocotb_test,top-measure-expiry-random,utm_top,dv/top,test_expiry,dv/top/sim_measure.f,,))
test-top-measure-expiry-random: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-expiry-random: export COCOTB_TEST_FILTER = RandomShortTimers

$(eval $(call cocotb_test,top-d4l2-expiry,utm_top,dv/top,test_expiry,dv/top/sim_d4l2.f,,))
test-top-d4l2-expiry: export UTM_GEOMETRY = 4,2,8,64,64
test-top-d4l2-expiry: export COCOTB_TEST_FILTER = BurstMisses|StartIntoParkedExpire|FlushParkedExpire|ResetParkedExpires|RandomShortTimers

$(eval $(call cocotb_test,top-default-expiry,utm_top,dv/top,test_expiry,dv/top/sim_default.f,,))
test-top-default-expiry: export UTM_GEOMETRY = 32,4,8,64,64
test-top-default-expiry: export COCOTB_TEST_FILTER = BurstMisses|FlushParkedExpire|ResetParkedExpires|RandomShortTimers

$(eval $(call cocotb_test,top-d64l3-expiry,utm_top,dv/top,test_expiry,dv/top/sim_d64l3.f,,))
test-top-d64l3-expiry: export UTM_GEOMETRY = 64,3,8,64,64
test-top-d64l3-expiry: export COCOTB_TEST_FILTER = RandomShortTimers

$(eval $(call cocotb_test,top-p1o1-expiry,utm_top,dv/top,test_expiry,dv/top/sim_p1o1.f,,))
test-top-p1o1-expiry: export UTM_GEOMETRY = 32,4,1,1,64
test-top-p1o1-expiry: export COCOTB_TEST_FILTER = RandomShortTimers

$(eval $(call cocotb_test,top-pnr-expiry,utm_top,dv/top,test_expiry,dv/top/sim_pnr.f,,))
test-top-pnr-expiry: export UTM_GEOMETRY = 8,3,8,64,64
test-top-pnr-expiry: export COCOTB_TEST_FILTER = RandomShortTimers

# ----------------------------------------------------------------------------
# Groups of one deadline: heavy ticks, MSHR priority, re-armed blocks, flush
# and fence during the group
# ----------------------------------------------------------------------------

$(eval $(call cocotb_test,top-measure-group,utm_top,dv/top,test_expiry,dv/top/sim_measure.f,,))
test-top-measure-group: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-group: export COCOTB_TEST_FILTER = HeavyTick|WideTick

$(eval $(call cocotb_test,top-measure-group-races,utm_top,dv/top,test_expiry,dv/top/sim_measure.f,,))
test-top-measure-group-races: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-group-races: export COCOTB_TEST_FILTER = GroupBeyondHeldMshrs|RestartAfterPop|GroupFlushFence

# ----------------------------------------------------------------------------
# Verilator
# ----------------------------------------------------------------------------

$(eval $(call cocotb_test_verilator,top-d4l2-verilator,utm_top,dv/top,test_top,dv/top/sim_d4l2.f,,))
test-top-d4l2-verilator: export UTM_GEOMETRY = 4,2,8,64,64
test-top-d4l2-verilator: export COCOTB_TEST_FILTER = Statuses|StaleAfterReuse|FailedInserts|RandomTraffic

# ----------------------------------------------------------------------------
# Hot blocks, certain fences and resets with the expiry pipeline full
# ----------------------------------------------------------------------------

$(eval $(call cocotb_test,top-measure-hot,utm_top,dv/top,test_hot,dv/top/sim_measure.f,,))
test-top-measure-hot: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-hot: export COCOTB_TEST_FILTER = HotBlocks|HotFillErrors|HotReset

$(eval $(call cocotb_test,top-d4l2-hot,utm_top,dv/top,test_hot,dv/top/sim_d4l2.f,,))
test-top-d4l2-hot: export UTM_GEOMETRY = 4,2,8,64,64
test-top-d4l2-hot: export COCOTB_TEST_FILTER = HotBlocks|HotFillErrors|HotReset

$(eval $(call cocotb_test,top-default-hot,utm_top,dv/top,test_hot,dv/top/sim_default.f,,))
test-top-default-hot: export UTM_GEOMETRY = 32,4,8,64,64
test-top-default-hot: export COCOTB_TEST_FILTER = HotBlocks|HotFillErrors|HotReset

$(eval $(call cocotb_test,top-measure-fences,utm_top,dv/top,test_faults,dv/top/sim_measure.f,,))
test-top-measure-fences: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-fences: export COCOTB_TEST_FILTER = StartInFencedBlock

$(eval $(call cocotb_test,top-measure-fences-behind,utm_top,dv/top,test_faults,dv/top/sim_measure.f,,))
test-top-measure-fences-behind: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-fences-behind: export COCOTB_TEST_FILTER = StartBehindClear

$(eval $(call cocotb_test,top-measure-fences-ahead,utm_top,dv/top,test_faults,dv/top/sim_measure.f,,))
test-top-measure-fences-ahead: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-fences-ahead: export COCOTB_TEST_FILTER = ClearAheadOfWritebackError

# The rounds of FenceClearRace run in two targets side by side, and each
# half holds offsets on both sides of the fence.
$(eval $(call cocotb_test,top-measure-fence-race-a,utm_top,dv/top,test_faults,dv/top/sim_measure.f,,))
test-top-measure-fence-race-a: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-fence-race-a: export COCOTB_TEST_FILTER = FenceClearRace
test-top-measure-fence-race-a: export UTM_RACE_OFFSETS = 1,3,6,0,-6

$(eval $(call cocotb_test,top-measure-fence-race-b,utm_top,dv/top,test_faults,dv/top/sim_measure.f,,))
test-top-measure-fence-race-b: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-fence-race-b: export COCOTB_TEST_FILTER = FenceClearRace
test-top-measure-fence-race-b: export UTM_RACE_OFFSETS = 2,4,8,-2,-6

# A fence clear, a HARVEST and STARTs of one block before the fence notice
$(eval $(call cocotb_test,top-measure-fence-harvest,utm_top,dv/top,test_faults,dv/top/sim_measure.f,,))
test-top-measure-fence-harvest: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-fence-harvest: export COCOTB_TEST_FILTER = ClearHarvestStart

# A LOST START whose entry write fails, then zeroing, fence clear and STARTs
$(eval $(call cocotb_test,top-measure-fence-lost-write,utm_top,dv/top,test_faults,dv/top/sim_measure.f,,))
test-top-measure-fence-lost-write: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-fence-lost-write: export COCOTB_TEST_FILTER = LostStartWriteError

# At seeds 12 and 15 the random start state of the measurement build holds
# an AXI valid high, with the block's reset already asserted at time 0. The
# rule takes its seed when it is defined, so the seed is fixed around it.
POWER_ON_SEED := $(SEED)
override SEED := 12
$(eval $(call cocotb_test,top-measure-power-on,utm_top,dv/top,test_top,dv/top/sim_measure.f,,))
override SEED := $(POWER_ON_SEED)
test-top-measure-power-on: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-power-on: export COCOTB_TEST_FILTER = PowerOnReset

$(eval $(call cocotb_test,top-measure-reset,utm_top,dv/top,test_faults,dv/top/sim_measure.f,,))
test-top-measure-reset: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-reset: export COCOTB_TEST_FILTER = ResetExpiryFull|ResetAssertOutputs

# ----------------------------------------------------------------------------
# Corner bins of the cover points
# ----------------------------------------------------------------------------

$(eval $(call cocotb_test,top-measure-cover,utm_top,dv/top,test_cover,dv/top/sim_measure.f,,))
test-top-measure-cover: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-cover: export COCOTB_TEST_FILTER = RootMatchOutcomes|FirstTimerRestart

# Event write responses held back, for events 4,096 cycles late and more
$(eval $(call cocotb_test,top-measure-late-events,utm_top,dv/top,test_cover,dv/top/sim_measure.f,,))
test-top-measure-late-events: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-late-events: export COCOTB_TEST_FILTER = LateEventWrites

# ----------------------------------------------------------------------------
# Measurements outside make test
# ----------------------------------------------------------------------------

# The timeliness figure needs at least 4,000 events at half load, which
# takes far longer than a CI target may, so it runs by hand at each seed
# (make measure-top SEED=N).
$(eval $(call cocotb_test,top-measure-timeliness,utm_top,dv/top,test_perf,dv/top/sim_measure.f,,))
test-top-measure-timeliness: export UTM_GEOMETRY = 8,4,8,64,4
test-top-measure-timeliness: export COCOTB_TEST_FILTER = Timeliness

TOP_MEASUREMENTS := test-top-measure-timeliness
TESTS := $(filter-out $(TOP_MEASUREMENTS),$(TESTS))

.PHONY: measure-top
measure-top: $(TOP_MEASUREMENTS)

# ----------------------------------------------------------------------------
# Order of the run
# ----------------------------------------------------------------------------

# A parallel make starts its goals in list order, and the folders of the
# unit benches come first. The longest top-level targets are moved to the
# front, so that none of them is started last and holds up the end.
TOP_LONG_TESTS := test-top-measure-fences-behind test-top-measure-fences-ahead \
                  test-top-measure-fences \
                  test-top-measure-fence-race-a test-top-measure-fence-race-b \
                  test-top-measure-flush test-top-measure-burst \
                  test-top-measure-latency test-top-measure-perf \
                  test-top-measure-models test-top-measure-hot \
                  test-top-measure-directed test-top-measure-reset \
                  test-top-measure-expiry-load test-top-measure-group \
                  test-top-measure-group-races test-top-d4l2-generation
TESTS := $(foreach name,$(TOP_LONG_TESTS),$(filter $(name),$(TESTS))) \
         $(filter-out $(TOP_LONG_TESTS),$(TESTS))
