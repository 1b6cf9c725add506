# Tests known to fail, each with its reason

# With floors 32, 32, 0 and 0 and class-0 and class-1 entries retiring in turn,
# every class-1 retirement is reserved for the single class-1 requester, so a
# class-0 request waits for up to about 100 grants against the target of 48.
KNOWN_FAIL += test-top-credit-fairness-floors

# The stash requests are not built and complete with NDERR.
KNOWN_FAIL += test-top-stash-declined-with-own-request
KNOWN_FAIL += test-top-stash-write-full test-top-stash-write-ptl test-top-stash-once-unique
KNOWN_FAIL += test-top-stash-once-shared test-top-stash-declined-dirty-third test-top-stash-invalid-target
KNOWN_FAIL += test-top-stash-target-holds test-top-stash-target-own-request test-top-stash-reset-busy
KNOWN_FAIL += test-top-random-stash
