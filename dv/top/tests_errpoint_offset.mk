# =============================================================================
# dv/top/tests_errpoint_offset.mk : 1e-2 point at a fixed read-clock offset
# =============================================================================

# Back-to-back sectors at the block's zone 7 point, 4.55 dB, the point of its
# worst fixed offset, with the read clock fixed at -0.2%. At a sector failure
# rate of 1e-2 more than 2 of 40 sectors fail with a probability of 0.75%
# (6.1% for more than 1), so 2 is the smallest limit that a block at the point
# passes in 99 runs of 100.
ERRPOINT_OFFSET_SNR     := 4.55
ERRPOINT_OFFSET_SECTORS := 40
ERRPOINT_OFFSET_LIMIT   := 2
ERRPOINT_OFFSET_ARGS     = +test=top_errpoint +snr=$(ERRPOINT_OFFSET_SNR) \
                           +sectors=$(ERRPOINT_OFFSET_SECTORS) +max_failed=$(ERRPOINT_OFFSET_LIMIT) \
                           +watchdog=$(call errpoint_watchdog,$(ERRPOINT_OFFSET_SECTORS))

TESTS += top_errpoint_minus

top_errpoint_minus_BIN   := top_bench
top_errpoint_minus_ARGS   = $(ERRPOINT_OFFSET_ARGS) +offset=-0.002
top_errpoint_minus_SEEDS := 1

# The same limit at both signs and at 0 on more seeds, outside CI
ERRPOINT_OFFSET_SEEDS ?= 1 2 3 4 5 6 7 8

top_errpoint_minus_long_ARGS = $(ERRPOINT_OFFSET_ARGS) +offset=-0.002
top_errpoint_zero_long_ARGS  = $(ERRPOINT_OFFSET_ARGS) +offset=0
top_errpoint_plus_long_ARGS  = $(ERRPOINT_OFFSET_ARGS) +offset=0.002

ERRPOINT_OFFSET_LONG := top_errpoint_minus_long top_errpoint_zero_long top_errpoint_plus_long

$(foreach t,$(ERRPOINT_OFFSET_LONG),$(eval $(t)_BIN := top_bench))
$(foreach t,$(ERRPOINT_OFFSET_LONG),$(eval $(t)_SEEDS := $(ERRPOINT_OFFSET_SEEDS)))

ERRPOINT_OFFSET_RESULTS = $(foreach t,$(ERRPOINT_OFFSET_LONG),$(foreach s,$($(t)_SEEDS),$(BUILD)/test/$(t)/seed$(s).result))

.PHONY: errpoint-offset

# Failed sectors of every offset over the seeds that reported them, then the
# summary, which fails if any run did
errpoint-offset: $(ERRPOINT_OFFSET_RESULTS)
	@cat $(patsubst %.result,%.log,$^) | awk ' \
	    /^errpoint: zone 7 / { n[$$7] += $$11; f[$$7] += $$13; runs[$$7]++ } \
	    END { for (o in n) printf "offset %+.2f%%  snr $(ERRPOINT_OFFSET_SNR) dB  failed %d of %d in %d runs\n", \
	      100 * o, f[o], n[o], runs[o] }' | sort -k2,2g
	$(call summarize,$^)
