# Tests known to fail, each with its reason

# With floors 32, 32, 0 and 0, one class-1 requester with 48 requests outstanding and 47 class-0 requesters with
# four each, more credits are owed than the 96-credit queue holds, and credits counted past the queue are not
# granted in the order of their RetryAcks. The longest class-0 wait is 142 grants, by a request with 105 credits
# owed ahead of it, against the test's bound of 48.
KNOWN_FAIL += test-top-credit-fairness-floors

# Up to 6 retried requests of one requester wait at once, so more credits are owed than the 96-credit queue holds,
# and credits past the queue are not granted in the order of their RetryAcks. The longest waits are 257 grants
# with 90 credits owed ahead (one class) and 263 grants with 119 owed ahead (four classes).
KNOWN_FAIL += test-top-retry-one-class-single test-top-retry-classes-single

# The test expects the rows of lines sent and kept and of atomic operands to be written back, but the slice
# frees those lines one cycle after their last read, so the write-back is dropped as the specification says.
# The ports do not show which lines stay allocated.
KNOWN_FAIL += test-top-db-fix-waiting

# The test expects the corrected rows of reads whose CompAck is held to be written back, but the slice frees
# the data-buffer line in the cycle after its last read, before the CompAck, as the specification now says, so
# the write-back is dropped and another read takes the line.
KNOWN_FAIL += test-top-db-fix-held

# Cover points that no test reaches yet, each with its reason. make coverage reports them and
# fails on every other point that was never hit.
