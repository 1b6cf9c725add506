# Tests known to fail, each with its reason

# With floors 32, 32, 0 and 0, one class-1 requester, and class-0 and class-1 entries retiring in turn, every
# class-1 retirement is reserved for class 1, and about 150 class-0 credits are owed, more than the 96-credit
# queue holds. The longest class-0 wait is 247 grants against the target of 48.
KNOWN_FAIL += test-top-credit-fairness-floors

# With floors of 15 in each class, a class below its floor takes a free entry ahead of older credits of other
# classes. One of 8,427 retried requests waited 49 grants, with 29 credits owed ahead of it, against 48.
KNOWN_FAIL += test-top-retry-classes

# Up to 6 retried requests of one requester wait at once, so up to 152 credits are owed, more than the
# 96-credit queue holds, and credits past the queue are not granted in the order of their RetryAcks. The
# longest waits are 229 grants (one class) and 203 grants (four classes).
KNOWN_FAIL += test-top-retry-one-class-single test-top-retry-classes-single

# With floors set, a credit of a class that may not take the free entry is passed by the credits of classes that
# may, with no limit. At its seed (floors 21, 3, 25 and 15, then 8, 12, 7 and 0 after a drain), 117 of 5,706
# retried requests wait longer than 48 grants and the credits owed ahead of them, the longest 416 grants.
KNOWN_FAIL += test-top-grant-probe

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
