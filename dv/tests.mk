TOP_TESTS := smoke random_mix random_mix_wide dr1_store_fill dr2_pairs dr3_release dr10_illegal \
  leader_wave evict_race evict_race_timed sys_release_order rel_lane_stall overcredit stream_miss hit_stream \
  store_stream acquire_latency

include dv/tests_epoch.mk dv/tests_regs.mk dv/tests_atomic.mk dv/tests_cover.mk dv/tests_release.mk \
  dv/tests_corner.mk dv/tests_wc.mk dv/tests_amoerr.mk dv/tests_werr.mk dv/tests_reset.mk

TESTS_LARGE := $(TOP_TESTS) $(EPOCH_TESTS) $(REGS_TESTS) $(ATOMIC_TESTS) $(COVER_TESTS) \
  $(RELEASE_TESTS) $(CORNER_TESTS) $(WC_TESTS) $(AMOERR_TESTS) $(WERR_TESTS) \
  $(RESET_TESTS)
TESTS_SMALL := $(TOP_TESTS) $(EPOCH_TESTS) $(REGS_TESTS) $(ATOMIC_TESTS) $(COVER_TESTS) \
  $(RELEASE_TESTS) $(CORNER_TESTS) $(WC_TESTS) $(AMOERR_TESTS) $(WERR_TESTS) \
  $(RESET_TESTS)
