# Tests known to fail, each with its reason

# With floors 32, 32, 0 and 0 and class-0 and class-1 entries retiring in turn,
# every class-1 retirement is reserved for the single class-1 requester, so a
# class-0 request waits for up to about 100 grants against the target of 48.
KNOWN_FAIL += test-top-credit-fairness-floors

# System-level cache
KNOWN_FAIL += test-top-slc-pull  # back-invalidation dirty data goes to memory and drops the SLC copy
# Seed 97: 26 single-bit pLRU errors with no pLRU write after them go uncounted, one double-bit pLRU error
# goes unlogged, and one single-bit error in a data-buffer check bit goes uncounted.
KNOWN_FAIL += test-top-recovery

# The stash requests are not built and complete with NDERR.
KNOWN_FAIL += test-top-stash-declined-with-own-request
# DCT is not built, so the SD owner gets SnpShared instead of SnpSharedFwd.
KNOWN_FAIL += test-top-sd-owner-keeps-sd
# DCT is not built, so a sole UD owner gets SnpUnique instead of SnpUniqueFwd.
KNOWN_FAIL += test-top-dct-readunique-sole-holder

# Direct transfers, exclusives and atomics, written ahead of their RTL
KNOWN_FAIL += test-top-latency-dct  # DCT not built: the owner gets a snoop without forwarding
KNOWN_FAIL += test-top-dct-forward  # DCT not built
KNOWN_FAIL += test-top-dmt-compack  # DMT not built: no memory read names the requester
KNOWN_FAIL += test-top-dwt  # DWT not built: writes get CompDBIDResp from the slice
KNOWN_FAIL += test-top-dmt-poison-write-waits  # DMT not built: the poisoned data comes through the slice
KNOWN_FAIL += test-top-watchdog-direct  # DMT and DCT not built, so no ReadReceipt or SnpRespFwded can be lost
KNOWN_FAIL += test-top-direct-fenced  # DMT not built: the read after the fence clear is not served by memory
KNOWN_FAIL += test-top-excl-two-stores  # exclusive monitor not built: exclusive requests take the error flow
KNOWN_FAIL += test-top-excl-retry  # exclusive monitor not built: exclusive requests take the error flow
KNOWN_FAIL += test-top-atomics  # atomics not built: they complete with NDERR
KNOWN_FAIL += test-top-random-direct  # direct transfers, exclusives and atomics not built
KNOWN_FAIL += test-top-random-direct-hot  # direct transfers, exclusives and atomics not built
# In error mode only a data-buffer error found on the send path zeroes the line. An SLC data error, poisoned
# snoop data, snoop data returned with DERR and a miss in a fenced set leave with their data, not zeroed.
KNOWN_FAIL += test-top-poison-paths-error
