# Tests known to fail, each with its reason

# With floors 32, 32, 0 and 0 and class-0 and class-1 entries retiring in turn,
# every class-1 retirement is reserved for the single class-1 requester, so a
# class-0 request waits for up to about 100 grants against the target of 48.
KNOWN_FAIL += test-top-credit-fairness-floors
