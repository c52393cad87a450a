# SF pipe bench failures

Each case was seen in the simulator against the RTL at commit 33faf3b, with the bench of this directory. Expected
behaviour is taken from the architecture notes ("SF pipe" and "Back-invalidation and sweeps"). Cycle numbers count
testbench cycles from time zero.

- SP1. A drain sweep passes a draining way that an older op on the set left invalid. Resolved by a change of the
  architecture notes, with no change to the RTL.
  - Test and seed: `sf_pipe_distance_sweep` seed 26 (Large) and `sf_pipe_distance_sweep_small` seed 27, variants 1
    and 3. Also seen once in random traffic, `sf_pipe_admit` with `+define+FB_BUILD_SMALL` and seed 53 (set 0x4b3,
    cycle 30016, an admitted EvictClean two cycles ahead of the sweep op). The seeds of the test lines of
    `sf_pipe_admit` do not reach it.
  - Stimulus: a full set (Large set 0x1b at distance 1) with line L in way 5, UX for agent 5, and one free way. Way 5
    is disabled for allocation and draining. Agent 5's EvictDirty of L is offered on the issue port, and the sweep op
    of the set 1 to 7 cycles after it. The EvictDirty hits way 5 and writes it I. In variant 3 its transaction holds
    way 5 for 100 cycles after the first pass, so the way is in the busy mask at the sweep op's P2.
  - Expected: the draining way stays pending, and its tracker entry is flagged, while it is in the busy mask or an
    older op on the set one to four cycles ahead hits it, and a busy way is left pending even when it is invalid.
    The first visit must not report way 5 done when the EvictDirty is one to four cycles ahead, nor at any distance
    in variant 3.
  - Seen: the first visit reports way 5 done and the set complete at every distance from 1 to 4 in variant 1 (at
    distance 4 the busy mask of the sweep op's P2 was 0x0020), and at every distance in variant 3. Where the entry
    stays valid (a ReadShared that forwards, a ReadUnique from another agent) the way stays pending as required.
  - Impact: way 5 holds no entry after the EvictDirty, so the drain itself loses nothing in these runs. The
    verification notes ("Drain and sweep-hold subset") speak of "drain work on a busy valid way", which matches the
    RTL rather than the architecture notes, so either the RTL or the architecture notes must change. The same rule guards the
    agent offline sweep against a way that a CleanInvalid has just written I while its snoop is still out. This
    bench runs no offline sweep, so the offline case was not tried.
  - Resolution: the architecture notes ("Back-invalidation and sweeps") now give a drain work only on a valid busy
    way. A draining way that is busy but invalid is done at once, because no first or completion pass writes a
    valid entry into a way that its transaction left invalid, so nothing can come back into it. The pending rule
    (busy mask, or an older op one to four cycles ahead that hits, allocates or victimizes the way) applies while
    the way holds a valid entry. For the offline sweep a busy way still has work when it is invalid. What was seen
    above is therefore the required behaviour. The bench now checks every drain visit against this rule, the
    flags and the complete report included, and sf_pipe_distance_sweep has a fifth variant, a ReadUnique that
    keeps the entry valid and holds the way for 100 cycles. Both lines pass at seeds 26 and 27 (18 first visits
    of a valid way kept pending, 3 valid ways passed when neither near nor busy, 14 invalid ways done at once in
    each build). `sf_pipe_admit` with `+define+FB_BUILD_SMALL` and seed 53 passes, but a copy of the bench that
    prints every drain visit to an invalid draining way that is busy or touched shows that seed 53 no longer
    reaches one with the present bench. Seed 57 reaches one (set 0x4bf, cycle 29802, touched by an older op) and
    passes. The offline case is still not run by this bench.

- SP2 (resolved in the notes). A miss one cycle behind the op that finds an uncorrectable tag does not take the way invalidated for it.
  - Resolution: the architecture notes now leave out of the victim candidates every way that an older op on the set
    changes, a way invalidated for a lost tag included, which is what the pipe does. The test expects the replay.
  - Test and seed: `sf_pipe_bypass_flags` seed 30 (Large) and `sf_pipe_bypass_flags_small` seed 31, variant 0 at
    gaps 3, 4 and 5. Seen against the RTL of commit 024076f.
  - Stimulus: a full set (Large set 0xf1) with every way SC for agent 1 and way 5 UX, two flipped bits in the tag
    codeword of way 2, and only way 2 enabled for allocation. O, a ReadOnce miss, is offered at P0 5254, M, a
    ReadShared miss, one cycle later, and Y, a ReadOnce miss, 3 to 5 cycles after O.
  - Expected: O invalidates way 2, marks the set tag-lost and logs ECC_TAG_UNCORR once. Way 2 is then an invalid
    candidate for M, because the architecture notes ("SF pipe") leave out only busy ways and ways that an older op
    hits, allocates or victimizes, so M takes way 2 on its first pass. Y gets way 2 holding M's line from the
    bypass, drops the flags of its own read and leaves way 2 alone.
  - Seen: M replays with REPLAY_ALL_BUSY at P0 5255 and takes way 2 on its reissue at P0 5268, 14 cycles behind O,
    so Y never takes M's line from the bypass over the bad row. The rest holds: one error event, Y writes no way 2
    macro, and a forwarded ReadShared of M's line later hits way 2 and its completion pass finds it there. The
    correctable variant passes at every gap.
  - Impact: with other ways allocatable, a miss one to four cycles behind the marking op would victimize a valid
    entry while an invalid way is free. The verification notes already say that such a miss takes the lost way
    only from five cycles behind on, so either the architecture notes must add the lost way to the exclusions or
    the RTL must make it a candidate. Until then the uncorrectable half of this test cannot reach the bypass it
    was written for.

- SP3 (resolved in the bench). The directory model gave no completion pass to a request that snoops a migratory
  grantee.
  - Test and seed: `sf_pipe_stash_random` seed 34 and `sf_pipe_stash_random_small` seed 35, in Verilator with a
    random initial state (`make coverage`), against the RTL of commit 6e4ff47. The simulator runs of the same lines
    and of 30 more seeds of the Large line (101 to 130) pass with the old model, so they never reach the case.
  - Stimulus: with migratory mode on and the threshold at 1, agent A gets a migratory grant on line L (UX, owner
    A, mig_grant set) and its transaction ends without a completion pass. A ReadShared or a ReadUnique of another
    agent then hits L and snoops A.
  - Expected by the protocol notes (Completion pass, "Any snoop of the owner of a UX entry with mig_grant set"):
    the request makes a completion pass, which decrements the counter when A was clean and clears mig_grant,
    unless the request was itself a new migratory grant. A ReadUnique keeps mig_grant in the entry as a mark
    until that pass.
  - Seen: the pipe sets need_comp_pass and keeps the mark as required, while the model expected no completion
    pass (Large, cycle 4465, a ReadShared of line 0x801c7 from agent 6).
  - Resolution: the model now asks for the completion pass in this case, keeps the mark on a ReadUnique, Upgrade
    or StoreExcl, and at the pass decrements the counter of a clean grantee and keeps mig_grant only for a
    ReadShared.
