# Tests known to fail, each with its reason

# With floors 32, 32, 0 and 0 and class-0 and class-1 entries retiring in turn,
# every class-1 retirement is reserved for the single class-1 requester, so a
# class-0 request waits for up to about 100 grants against the target of 48.
KNOWN_FAIL += test-top-credit-fairness-floors

# A memory CompData beat that reaches an expired read 0 to 5 cycles after the
# error interrupt is still written into a data-buffer line 4 to 9 cycles after
# the interrupt, which the late-beat rule forbids.
KNOWN_FAIL += test-top-late-beat-memory

# A data-buffer row corrected on the send of an SLC fill line is not written
# back, so the fill reads the same error again and the count rises twice.
KNOWN_FAIL += test-top-db-row-writeback

# Cover points that no test reaches yet, each with its reason. make coverage reports them and
# fails on every other point that was never hit.
# No top-level test lets a tracker watchdog expire while the entry waits only for CompAck.
KNOWN_UNHIT += c_wdog_comp_ack
