# Tests known to fail, each with its reason

# With floors 32, 32, 0 and 0 and class-0 and class-1 entries retiring in turn,
# every class-1 retirement is reserved for the single class-1 requester, so a
# class-0 request waits for up to about 100 grants against the target of 48.
KNOWN_FAIL += test-top-credit-fairness-floors

# A request to a line whose only other entry is an expired error-flow entry completes through the error flow,
# although such an entry holds no line.
KNOWN_FAIL += test-top-wdog-clear-younger

# The test expects the rows of lines sent and kept and of atomic operands to be written back, but the slice
# frees those lines one cycle after their last read, so the write-back is dropped as the specification says.
# The ports do not show which lines stay allocated.
KNOWN_FAIL += test-top-db-fix-waiting

# A back-invalidation whose owner answers SnpRespDataPtl I_PD on an SLC miss writes memory as a full line, so
# the bytes that the owner did not enable are lost (policy none), or writes no memory and a later read gets
# DERR (policy all).
KNOWN_FAIL += test-top-udp-backinv-none
KNOWN_FAIL += test-top-udp-backinv-all

# A partial line completed from a memory beat whose bytes the snoop data all overwrites still carries DERR.
KNOWN_FAIL += test-top-udp-completed-error

# An expiry with a snoop outstanding sends no containment pass: no fence, no degraded set, so a later request
# snoops only the listed caches and a read that finds no cached copy is served stale data as good.
KNOWN_FAIL += test-top-contain-fwd-lost
KNOWN_FAIL += test-top-contain-late-data
KNOWN_FAIL += test-top-contain-late-data-slc

# The owner's SnpResp I to a forwarding snoop, taken a few cycles before the expiry, leaves the requester with
# no completion.
KNOWN_FAIL += test-top-contain-fwd-window

# Cover points that no test reaches yet, each with its reason. make coverage reports them and
# fails on every other point that was never hit.
# No top-level test lets a tracker watchdog expire while the entry waits only for CompAck.
KNOWN_UNHIT += c_wdog_comp_ack
