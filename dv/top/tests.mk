# ============================================================================
# tests.mk
# Top-level tests of utm_top on every build
# ============================================================================

# Each target runs the cases of one test module on one build. Which of its
# cases a run takes depends on the suite (dv/suites.mk): every case in make
# regress, and in make ci each case once, either on Verilator under coverage
# or on the simulator.

# GEOMETRY register of each build: D, LEVELS, PORTS, OWNERS, CACHE_BLOCKS
GEOMETRY_measure := 8,4,8,64,4
GEOMETRY_default := 32,4,8,64,64
GEOMETRY_pnr     := 8,3,8,64,64
GEOMETRY_d4l2    := 4,2,8,64,64
GEOMETRY_d64l3   := 64,3,8,64,64
GEOMETRY_p1o1    := 32,4,1,1,64

# top-level target
#   $(1) name   $(2) test module   $(3) build   $(4) cases (A|B|...)
define top_test
$$(eval $$(call cocotb_test,$(1),utm_top,dv/top,$(2),dv/top/sim_$(3).f,,))
TOP_TESTS        += test-$(1)
TOP_CASES_$(1)   := $(subst |, ,$(4))
test-$(1): export UTM_GEOMETRY = $(GEOMETRY_$(3))
test-$(1): export COCOTB_TEST_FILTER = $$(call suite_filter,$(1))
endef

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

$(eval $(call top_test,top-measure-directed,test_top,measure,RegisterMap|QuietBeforeEnable|Statuses|ExpiryOrder|LongDurations|TickWrap|RingToQuota|RingRegisters|Interrupts))
$(eval $(call top_test,top-measure-races,test_top,measure,StopAtExpiry|FailedInserts|RestartRaise|ResetInTraffic))
$(eval $(call top_test,top-measure-random,test_top,measure,RandomTraffic|RandomBackpressure))

# RandomBackpressure at seed 13, where an event is written later than the
# specification's lateness bound allows. The seed is fixed around the rule.
BACKPRESSURE_SEED := $(SEED)
override SEED := 13
$(eval $(call top_test,top-measure-backpressure-13,test_top,measure,RandomBackpressure))
override SEED := $(BACKPRESSURE_SEED)

$(eval $(call top_test,top-measure-perf,test_perf,measure,ThroughputHits|RandomHandles))
$(eval $(call top_test,top-measure-latency,test_perf,measure,StartLatency))
$(eval $(call top_test,top-measure-burst,test_perf,measure,FillAndBurst))
$(eval $(call top_test,top-measure-flush,test_perf,measure,FlushCost))
$(eval $(call top_test,top-measure-pop-loop,test_perf,measure,PopLoop))
$(eval $(call top_test,top-measure-prefetch,test_perf,measure,PrefetchHalfLoad|PrefetchEvicted|PrefetchRace))

$(eval $(call top_test,top-measure-faults,test_faults,measure,FillErrorLoad|FillDecerr|FenceClearCases|FenceReserved|WritebackError|FenceAfterClear|ResetInFenceClear|RingWriteErrors))
$(eval $(call top_test,top-measure-sweep,test_faults,measure,FlushUnderTraffic|FlushExpiryRace|FlushReenable|RebuildUnderTraffic|SweepRefusals|ResetMidWalk|FlushFenced))
$(eval $(call top_test,top-measure-order,test_faults,measure,CrossPortHandles|ProducerBound|NowWriteInFlight))

# ----------------------------------------------------------------------------
# Protocol model counterexamples and expiry review cases
# ----------------------------------------------------------------------------

$(eval $(call top_test,top-measure-models,test_models,measure,StopRetryAtExpiry|ZeroDurationAtTick|RestartAtMissedPop))
$(eval $(call top_test,top-measure-expiry-review,test_models,measure,ExpiryUnderCommandMisses|StopOfPrefetchedBlock|ExpireFillError))
$(eval $(call top_test,top-d4l2-models,test_models,d4l2,ZeroDurationAtTick))

# ----------------------------------------------------------------------------
# Other builds
# ----------------------------------------------------------------------------

$(eval $(call top_test,top-default,test_top,default,Smoke))
$(eval $(call top_test,top-default-faults,test_faults,default,RingWriteErrors|FlushExpiryRace|FlushReenable|SweepRefusals|NowWriteInFlight|FillErrorLoad))
$(eval $(call top_test,top-d64l3-faults,test_faults,d64l3,RingWriteErrors|FlushExpiryRace|FlushReenable|SweepRefusals|NowWriteInFlight|FillErrorLoad))
$(eval $(call top_test,top-default-sweep,test_faults,default,FlushUnderTraffic|RebuildUnderTraffic|ResetMidWalk|CrossPortHandles|ProducerBound))
$(eval $(call top_test,top-d64l3-sweep,test_faults,d64l3,FlushUnderTraffic|RebuildUnderTraffic|ResetMidWalk|CrossPortHandles|ProducerBound))
$(eval $(call top_test,top-d4l2,test_top,d4l2,Statuses|FullOccupancy|StaleAfterReuse|RandomTraffic|FailedInserts|TickWrap|QuotaRace|TickRestart|ConsumerIndexBits))

# One slot reused until its generation wraps, in a target of its own
# because its 4,098 rounds take several times as long as the rest of top-d4l2
$(eval $(call top_test,top-d4l2-generation,test_top,d4l2,GenerationWrap))

$(eval $(call top_test,top-d4l2-faults,test_faults,d4l2,FullFenced|NowWriteInFlight|FlushExpiryRace))
$(eval $(call top_test,top-d64l3,test_top,d64l3,Smoke|ExpiryOrder))
$(eval $(call top_test,top-p1o1,test_top,p1o1,Statuses|RingToQuota|RandomTraffic))

# ----------------------------------------------------------------------------
# Expiry against misses, fences, flushes, resets and load
# ----------------------------------------------------------------------------

$(eval $(call top_test,top-measure-expiry,test_expiry,measure,BurstMisses|ParkedExpireFillError|StartIntoParkedExpire|PrefetchMovedOut))
$(eval $(call top_test,top-measure-expiry-races,test_expiry,measure,FlushParkedExpire|FenceClearParkedExpire|ResetParkedExpires|GateFullStart))
$(eval $(call top_test,top-measure-gate,test_expiry,measure,GateSweepAtTick))
$(eval $(call top_test,top-measure-expiry-load,test_expiry,measure,SaturationTimeliness))
$(eval $(call top_test,top-measure-expiry-random,test_expiry,measure,RandomShortTimers))
$(eval $(call top_test,top-d4l2-expiry,test_expiry,d4l2,BurstMisses|StartIntoParkedExpire|FlushParkedExpire|ResetParkedExpires|RandomShortTimers))
$(eval $(call top_test,top-default-expiry,test_expiry,default,BurstMisses|FlushParkedExpire|ResetParkedExpires|RandomShortTimers))
$(eval $(call top_test,top-d64l3-expiry,test_expiry,d64l3,RandomShortTimers))
$(eval $(call top_test,top-p1o1-expiry,test_expiry,p1o1,RandomShortTimers))
$(eval $(call top_test,top-pnr-expiry,test_expiry,pnr,RandomShortTimers))

# ----------------------------------------------------------------------------
# Groups of one deadline: heavy ticks, MSHR priority, re-armed blocks, flush
# and fence during the group
# ----------------------------------------------------------------------------

$(eval $(call top_test,top-measure-group,test_expiry,measure,HeavyTick|WideTick))
$(eval $(call top_test,top-measure-group-races,test_expiry,measure,GroupBeyondHeldMshrs|RestartAfterPop|GroupFlushFence))

# ----------------------------------------------------------------------------
# Hot blocks, certain fences and resets with the expiry pipeline full
# ----------------------------------------------------------------------------

$(eval $(call top_test,top-measure-hot,test_hot,measure,HotBlocks|HotFillErrors|HotReset))
$(eval $(call top_test,top-d4l2-hot,test_hot,d4l2,HotBlocks|HotFillErrors|HotReset))
$(eval $(call top_test,top-default-hot,test_hot,default,HotBlocks|HotFillErrors|HotReset))
$(eval $(call top_test,top-measure-fences,test_faults,measure,StartInFencedBlock))
$(eval $(call top_test,top-measure-fences-behind,test_faults,measure,StartBehindClear))
$(eval $(call top_test,top-measure-fences-ahead,test_faults,measure,ClearAheadOfWritebackError))

# The rounds of FenceClearRace run in two targets side by side, and each
# half holds offsets on both sides of the fence.
$(eval $(call top_test,top-measure-fence-race-a,test_faults,measure,FenceClearRace))
test-top-measure-fence-race-a: export UTM_RACE_OFFSETS = 1,3,6,0,-6
$(eval $(call top_test,top-measure-fence-race-b,test_faults,measure,FenceClearRace))
test-top-measure-fence-race-b: export UTM_RACE_OFFSETS = 2,4,8,-2,-6

# A fence clear, a HARVEST and STARTs of one block before the fence notice
$(eval $(call top_test,top-measure-fence-harvest,test_faults,measure,ClearHarvestStart))

# A LOST START whose entry write fails, then zeroing, fence clear and STARTs
$(eval $(call top_test,top-measure-fence-lost-write,test_faults,measure,LostStartWriteError))

# At seeds 12 and 15 the random start state of the measurement build holds
# an AXI valid high, with the block's reset already asserted at time 0. The
# rule takes its seed when it is defined, so the seed is fixed around it.
POWER_ON_SEED := $(SEED)
override SEED := 12
$(eval $(call top_test,top-measure-power-on,test_top,measure,PowerOnReset))
override SEED := $(POWER_ON_SEED)

$(eval $(call top_test,top-measure-reset,test_faults,measure,ResetExpiryFull|ResetAssertOutputs))

# ----------------------------------------------------------------------------
# Corner bins of the cover points
# ----------------------------------------------------------------------------

$(eval $(call top_test,top-measure-cover,test_cover,measure,RootMatchOutcomes|FirstTimerRestart))

# Event write responses held back, for events 4,096 cycles late and more
$(eval $(call top_test,top-measure-late-events,test_cover,measure,LateEventWrites))

# ----------------------------------------------------------------------------
# Timeliness
# ----------------------------------------------------------------------------

# The timeliness figure needs at least 4,000 events at half load, about
# 26 minutes of simulation, so it runs in make regress at seeds 1 to 3.
$(eval $(call top_test,top-measure-timeliness,test_perf,measure,Timeliness))

# ----------------------------------------------------------------------------
# Next-group prefetch: a held tick under load, a prefetch behind a failing
# writeback, kept lines under event back-pressure and random short timers
# ----------------------------------------------------------------------------

$(eval $(call top_test,top-measure-held,test_prefetch,measure,HeldTick|GroupEventBackpressure))
$(eval $(call top_test,top-measure-prefetch-fence,test_prefetch,measure,PrefetchBehindFailedWriteback))
$(eval $(call top_test,top-measure-prefetch-random,test_prefetch,measure,RandomNextGroups))
$(eval $(call top_test,top-default-prefetch-random,test_prefetch,default,RandomNextGroups))
$(eval $(call top_test,top-pnr-prefetch-random,test_prefetch,pnr,RandomNextGroups))
$(eval $(call top_test,top-d4l2-prefetch-random,test_prefetch,d4l2,RandomNextGroups))
$(eval $(call top_test,top-d64l3-prefetch-random,test_prefetch,d64l3,RandomNextGroups))
$(eval $(call top_test,top-p1o1-prefetch-random,test_prefetch,p1o1,RandomNextGroups))

# ----------------------------------------------------------------------------
# Service under scarce memory: misses with few reads open, a due group
# behind misses on every port, round-robin shares and a prefetched group
# under misses
# ----------------------------------------------------------------------------

$(eval $(call top_test,top-default-scarce-reads,test_service,default,ScarceReads))
$(eval $(call top_test,top-default-scarce-reads-2,test_service,default,ScarceReads))
test-top-default-scarce-reads-2: export UTM_READ_CAP = 2
$(eval $(call top_test,top-default-scarce-reads-6,test_service,default,ScarceReads))
test-top-default-scarce-reads-6: export UTM_READ_CAP = 6
$(eval $(call top_test,top-default-expiry-misses,test_service,default,ExpiryBehindMisses))
$(eval $(call top_test,top-default-shares,test_service,default,WeightedShares|EqualShares))
$(eval $(call top_test,top-d4l2-shares,test_service,d4l2,WeightedShares))
$(eval $(call top_test,top-default-group-misses,test_service,default,GroupUnderMisses))
