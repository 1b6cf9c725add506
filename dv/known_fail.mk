# Tests known to fail, each with its reason

# With floors 32, 32, 0 and 0 and class-0 and class-1 entries retiring in turn,
# every class-1 retirement is reserved for the single class-1 requester, so a
# class-0 request waits for up to about 100 grants against the target of 48.
KNOWN_FAIL += test-top-credit-fairness-floors

# System-level cache
KNOWN_FAIL += test-top-slc-pull  # back-invalidation dirty data goes to memory and drops the SLC copy

# The stash requests are not built and complete with NDERR.
KNOWN_FAIL += test-top-stash-declined-with-own-request

# In error mode only a data-buffer error found on the send path zeroes the line. An SLC data error, poisoned
# snoop data, snoop data returned with DERR and a miss in a fenced set leave with their data, not zeroed.
KNOWN_FAIL += test-top-poison-paths-error
