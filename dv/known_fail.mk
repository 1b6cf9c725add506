# Tests known to fail, each with its reason

# With floors 32, 32, 0 and 0 and class-0 and class-1 entries retiring in turn,
# every class-1 retirement is reserved for the single class-1 requester, so a
# class-0 request waits for up to about 100 grants against the target of 48.
KNOWN_FAIL += test-top-credit-fairness-floors

# System-level cache
KNOWN_FAIL += test-top-slc-pull  # back-invalidation dirty data goes to memory and drops the SLC copy
KNOWN_FAIL += test-top-recovery  # single-bit errors in pLRU reads that no pLRU write follows go uncounted

# The stash requests are not built and complete with NDERR.
KNOWN_FAIL += test-top-stash-declined-with-own-request
# DCT is not built, so the SD owner gets SnpShared instead of SnpSharedFwd.
KNOWN_FAIL += test-top-sd-owner-keeps-sd
# DCT is not built, so a sole UD owner gets SnpUnique instead of SnpUniqueFwd.
KNOWN_FAIL += test-top-dct-readunique-sole-holder
