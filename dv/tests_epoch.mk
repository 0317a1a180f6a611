EPOCH_TESTS := remote_flag fill_before_acquire secondary_newer epoch_wrap dr5_sys_release \
  dr7_release_pair dr11_acquire_miss dr12_release_burst sweep_slots epoch_random epoch_window \
  epoch_age

# Extra testbench builds with swept parameters, one word each: name:design build:overrides:tests,
# with commas between overrides and between tests. The short list runs in make test and covers
# every swept value together with the two default builds; make sweep runs the full list.
SWEEP_SHORT := \
  wide_e4:large:-GWays=2,-GEpochW=4,-GWaves=64:dr11_acquire_miss,epoch_wrap,epoch_window,epoch_age \
  small_e16:small:-GEpochW=16,-GWays=16,-GMshrs=4,-GWaves=2:epoch_random,random_mix

# The entries of the short list keep their make test lists, and take the atomic tests and, at 64
# waves, random_mix_wide only in make sweep.
sweep_atomic := ,atomic_random,atomic_random_remote
sweep_more_wide_e4 := $(sweep_atomic),random_mix_wide
sweep_more_small_e16 := $(sweep_atomic)

SWEEP_ALL := $(foreach entry,$(SWEEP_SHORT),$(entry)$(sweep_more_$(word 1,$(subst :, ,$(entry))))) \
  small_e4:small:-GEpochW=4,-GWays=2,-GMshrs=4,-GWaves=2:epoch_random,random_mix,epoch_wrap,epoch_age$(sweep_atomic) \
  large_e16:large:-GEpochW=16,-GWays=16,-GMshrs=64,-GWaves=64:epoch_random,random_mix$(sweep_atomic),random_mix_wide \
  large_e6:large:-GEpochW=6,-GWays=16,-GMshrs=4,-GWaves=2:epoch_random,random_mix,epoch_wrap,epoch_age$(sweep_atomic) \
  small_e12:small:-GEpochW=12,-GWays=2,-GMshrs=64,-GWaves=64:epoch_random,random_mix$(sweep_atomic),random_mix_wide \
  wide_e4_default:large:-GWays=2,-GEpochW=4:dr11_acquire_miss,epoch_wrap,epoch_random,epoch_age$(sweep_atomic) \
  small_e4_dr11:small:-GEpochW=4:dr11_acquire_miss,epoch_wrap,epoch_random,epoch_age$(sweep_atomic)

# A build picked on the command line (as the mutant runs do) runs without the extra builds.
ifeq ($(origin BUILDS),command line)
export SWEEP_BUILDS :=
else
export SWEEP_BUILDS := $(SWEEP_SHORT)
endif
