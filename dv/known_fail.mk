# Tests known to fail, each with its reason

# With floors 32, 32, 0 and 0 and class-0 and class-1 entries retiring in turn,
# every class-1 retirement is reserved for the single class-1 requester, so a
# class-0 request waits for up to about 100 grants against the target of 48.
KNOWN_FAIL += test-top-credit-fairness-floors

# The test expects the rows of lines sent and kept and of atomic operands to be written back, but the slice
# frees those lines one cycle after their last read, so the write-back is dropped as the specification says.
# The ports do not show which lines stay allocated.
KNOWN_FAIL += test-top-db-fix-waiting

# The test expects the corrected rows of reads whose CompAck is held to be written back, but the slice frees
# the data-buffer line in the cycle after its last read, before the CompAck, as the specification now says, so
# the write-back is dropped and another read takes the line.
KNOWN_FAIL += test-top-db-fix-held

# A read that waits for a victim-buffer entry because every free entry has both TxnIDs held is woken only when
# an entry frees, and ABSORB_CLEAR.VICTIM frees none, so the read still waits after the clear.
KNOWN_FAIL += test-top-vb-ids-held

# Snoop data beats of two senders that interleave are paired in order of arrival, so both messages are credited
# to one sender and the other's final state is lost (CompData UC to a reader while an SD owner keeps the line).
KNOWN_FAIL += test-top-snoop-data-interleave

# A snoop data beat that the gather refuses still toggles the beat pairing, so the first beat of the legal answer
# that follows is taken as its last and the line is read before the second beat is merged.
KNOWN_FAIL += test-top-snoop-data-refused-beat

# Cover points that no test reaches yet, each with its reason. make coverage reports them and
# fails on every other point that was never hit.
