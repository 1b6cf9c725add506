# Tests known to fail, each with its reason

# With floors 32, 32, 0 and 0 and class-0 and class-1 entries retiring in turn,
# every class-1 retirement is reserved for the single class-1 requester, so a
# class-0 request waits for up to about 100 grants against the target of 48.
KNOWN_FAIL += test-top-credit-fairness-floors

# The expired entry now completes its held ReadOnce with CompData and NDERR and
# absorbs the line, and the test still expects that read to complete from memory.
KNOWN_FAIL += test-top-watchdog
# System-level cache tests, written from the specification before the SLC RTL
# exists in this build, where every lookup misses and nothing is allocated
KNOWN_FAIL += test-top-latency-slc-hit  # needs the SLC: the second read misses
KNOWN_FAIL += test-top-throughput  # needs the SLC: reads go to memory, about 0.48 beats per cycle
KNOWN_FAIL += test-top-slc-hit  # needs the SLC: a read miss allocates nothing
KNOWN_FAIL += test-top-slc-policy  # needs the SLC: allocation by group policy and way mask
KNOWN_FAIL += test-top-slc-victim-race  # needs the SLC: dirty allocation and victim write-back
KNOWN_FAIL += test-top-slc-pull  # needs the SLC: copy-back and snoop data are not taken in
KNOWN_FAIL += test-top-slc-rmw  # needs the SLC: partial writes are not merged in the SLC
KNOWN_FAIL += test-top-slc-ce  # needs the SLC: no line to flip a bit in
KNOWN_FAIL += test-top-slc-data-ue  # needs the SLC: no line to flip bits in
KNOWN_FAIL += test-top-slc-tag-ue  # needs the SLC tag error handling and the fence registers
KNOWN_FAIL += test-top-slc-scrub  # needs the SLC and its scrubber
KNOWN_FAIL += test-top-slc-modes  # needs the SLC: allocation modes have no effect
KNOWN_FAIL += test-top-slc-cmo  # needs the SLC: maintenance of dirty SLC lines
KNOWN_FAIL += test-top-slc-random-8  # needs the SLC: the data banks are never used
KNOWN_FAIL += test-top-slc-random-32  # needs the SLC: the data banks are never used

# With floors 32, 32, 0 and 0 and class-0 and class-1 entries retiring in turn,
# every class-1 retirement is reserved for the single class-1 requester, so a
# class-0 request waits for up to about 100 grants against the target of 48.
KNOWN_FAIL += test-top-credit-fairness-floors
# The stash requests are not built and complete with NDERR.
KNOWN_FAIL += test-top-stash-declined-with-own-request
# An SD owner's SnpRespData I_PD to SnpClean is taken instead of logged and dropped, and DCT is not built.
KNOWN_FAIL += test-top-sd-owner-keeps-sd
# DCT is not built, so a sole UD owner gets SnpUnique instead of SnpUniqueFwd.
KNOWN_FAIL += test-top-dct-readunique-sole-holder
