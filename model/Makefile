BUILD_DIR ?= $(abspath $(CURDIR)/../build/model)
THREADS ?= 1
RUN = sh run.sh

# protocol runs: epochs and loads at 2-bit epochs, releases, epochs and loads at 4-bit epochs
PROTOCOL_EPOCHS =
PROTOCOL_RELEASES = LineCount=1 UseLoads=0 UseRemote=0 UseReleases=1 WriteTagCount=2
PROTOCOL_WIDE = EpochW=4 UseStores=0 UseReductions=0 UseSystem=0

# pipeline runs: writes and releases on one line, epochs and loads on two lines (also at 3-bit
# epochs, the narrowest width at which the acquire forward decides a hit), evictions
PIPELINE_DATA =
PIPELINE_EPOCHS = LineCount=2 QueueDepth=2 OtherWaveOps=0 WriteTagCount=1 UseAcquires=1 UseRemote=1 UseStores=0 UseReductions=0 UseReleases=0
PIPELINE_EVICT = LineCount=2 QueueDepth=2 OtherWaveOps=1 WriteTagCount=1 UseReductions=0 UseReleases=0

.PHONY: all protocol pipeline mutants

all: protocol pipeline

protocol:
	$(RUN) protocol.m protocol-epochs $(BUILD_DIR) $(THREADS) $(PROTOCOL_EPOCHS)
	$(RUN) protocol.m protocol-releases $(BUILD_DIR) $(THREADS) $(PROTOCOL_RELEASES)
	$(RUN) protocol.m protocol-wide $(BUILD_DIR) $(THREADS) $(PROTOCOL_WIDE)

pipeline:
	$(RUN) pipeline.m pipeline-data $(BUILD_DIR) $(THREADS) $(PIPELINE_DATA)
	$(RUN) pipeline.m pipeline-epochs $(BUILD_DIR) $(THREADS) $(PIPELINE_EPOCHS)
	$(RUN) pipeline.m pipeline-epochs-wide $(BUILD_DIR) $(THREADS) $(PIPELINE_EPOCHS) EpochW=3
	$(RUN) pipeline.m pipeline-evict $(BUILD_DIR) $(THREADS) $(PIPELINE_EVICT)

# the plan as first written and single faults, each of which must be found
mutants:
	$(RUN) -x protocol.m plan-workgroup-acquire $(BUILD_DIR) $(THREADS) $(PROTOCOL_EPOCHS) PlanWorkgroup=1
	$(RUN) -x protocol.m plan-workgroup-release $(BUILD_DIR) $(THREADS) $(PROTOCOL_RELEASES) PlanWorkgroup=1
	$(RUN) -x protocol.m plan-release-bits $(BUILD_DIR) $(THREADS) $(PROTOCOL_RELEASES) PlanReleaseBits=1 UseSystem=0
	$(RUN) -x protocol.m plan-release-scope $(BUILD_DIR) $(THREADS) $(PROTOCOL_RELEASES) PlanReleaseBits=2
	$(RUN) -x protocol.m mutant-no-flush $(BUILD_DIR) $(THREADS) $(PROTOCOL_EPOCHS) MutNoFlush=1
	$(RUN) -x protocol.m mutant-store-keeps-mshr $(BUILD_DIR) $(THREADS) $(PROTOCOL_EPOCHS) MutStoreKeepsMshr=1
	$(RUN) -x protocol.m mutant-always-reuse $(BUILD_DIR) $(THREADS) $(PROTOCOL_EPOCHS) MutAlwaysReuse=1
	$(RUN) -x protocol.m mutant-no-clamp $(BUILD_DIR) $(THREADS) $(PROTOCOL_WIDE) MutNoClamp=1
	$(RUN) -x protocol.m mutant-no-urgent $(BUILD_DIR) $(THREADS) $(PROTOCOL_EPOCHS) MutNoUrgent=1
	$(RUN) -x pipeline.m plan-no-pending-push-load $(BUILD_DIR) $(THREADS) $(PIPELINE_DATA) PlanNoPendingPush=1 UseStores=0
	$(RUN) -x pipeline.m plan-no-pending-push-store $(BUILD_DIR) $(THREADS) $(PIPELINE_DATA) PlanNoPendingPush=1 UseLoads=0
	$(RUN) -x pipeline.m plan-tag-read-first $(BUILD_DIR) $(THREADS) $(PIPELINE_EPOCHS) PlanTagReadFirst=1
	$(RUN) -x pipeline.m mutant-no-record $(BUILD_DIR) $(THREADS) $(PIPELINE_DATA) MutNoRecord=1
	$(RUN) -x pipeline.m mutant-no-line-hold $(BUILD_DIR) $(THREADS) $(PIPELINE_DATA) MutNoLineHold=1
	$(RUN) -x pipeline.m mutant-link-ignores-pending $(BUILD_DIR) $(THREADS) $(PIPELINE_DATA) MutLinkIgnoresPending=1
	$(RUN) -x pipeline.m mutant-no-victim-check $(BUILD_DIR) $(THREADS) $(PIPELINE_EVICT) MutNoVictimCheck=1
	$(RUN) -x pipeline.m mutant-lazy-sweep $(BUILD_DIR) $(THREADS) $(PIPELINE_EPOCHS) SweepUrgent=1
	$(RUN) -x pipeline.m mutant-no-acquire-forward $(BUILD_DIR) $(THREADS) $(PIPELINE_EPOCHS) EpochW=3 MutNoAcquireForward=1
