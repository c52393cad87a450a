Design review
=============

The slice architecture was reviewed before design work by reviewers who had no
part in the plan and were given only the requirements and the plan. They worked
concrete cases through it by reading and calculation, and reported only faults
they could show with a failing case. A second review of the protocol rules
reported six more cases, listed as SR-1 to SR-6. Every fix of the DR and SR rows
is part of the architecture and protocol notes.

A third review looked at the re-timed SF pipe and tracker, in which the victim
candidate masks are built at P3, the victim way is registered so that the
back-invalidation request and the victim query leave from P5, the monitor is
asked at P3, the speculative read leaves from a register, the tracker arbiters
are split into groups, the sweep hold has more release points and a credit grant
to an agent going offline is reclaimed. It was worked from the documents alone
and reported five cases, TR-1 to TR-5. Their fixes are now part of the
architecture and protocol notes. The monitor query of a StoreExcl moved to P2
after that review, with its answer at P3. No review of that change is
recorded here.

A fourth review took the way drain that moves entries into free ways of their
set, from the architecture and protocol notes and the register map alone. It
reported eight cases, MV-1 to MV-8, and their fixes are part of those notes. Two
findings of the plan itself come first: WD-1, the drain that missed its target
under load, and TB-1, unit budgets that did not add up across a border.

The WD, TB and MV rows take their results from later runs than the rest of the
table: ``make test`` on commit 9fc9b9e (131 tests, all passed), ``make model``
on commit 2325ac8, and the synthesis and layout runs that the timing notes list.
Their tests were written for these cases and are described here as the
verification notes describe them. Their code was not read again for this table.

The SF pipe bench tests that DR-5 and MV-8 name for the pipe with the PA stage
take their results from ``make test`` on commit 41d0c12.

A fifth review took the SF pipe whose macro pins are driven from registers, with
the PA stage, the write at P6, the P7 history and the lookup chosen in its
admission cycle, from the requirements, the architecture notes and the
interface between the units alone, before the RTL was written. It reported four
cases, PR-1 to PR-4. Two more rows come from the same change: SP-1, found by the
SF pipe bench, and OT-1, a fault of the offline operation found by reading the
notes while the release was prepared. Their results come from the release run
of ``make test`` (through ``bash .ci/run``) and ``make model`` on the release
sources.

In the release run of ``make test``, which ``bash .ci/run`` made on a clean
clone of commit ``a9ff6d6`` (the release RTL), all 165 tests passed, every test
that this table names among them, top_way_drain_load included.

The covering tests are named as ``make test`` names them, and ``make model``
stands for the two protocol models. We read the code of every test named here
and list it only where it drives the failing case or checks the fix directly.
Random traffic that may reach a case without a check that it did is not counted.

The result column comes from one run made for this table on 20 December 2026,
on commit 81fd359, which carries the RTL after the last design change of that
day. No file of the work tree was edited while the run went on. The 42 tests
that the table names ran in the simulator with
``make test ONLY='^(...)$' JOBS=3``, the pattern naming exactly those tests,
at the runner's limit of 300 s per test. 41 passed, and top_way_drain_load
failed its drain-time target. ``make model JOBS=3`` followed on the same
commit, and both models passed, the message model with 299,565 states in 32 s
and the pipe model with 2,942,297 states in 66 s of wall-clock time. "Known
issue" marks a test that failed and is listed in ``dv/tests/known_issues.txt``.
The cover counts of the DR-9 row come from a separate run of
``make coverage ONLY='^(...)$' JOBS=3`` on the same sources, for the three
tests of that row named in the pattern. That target reported a failure, as it
must for three tests against the line, branch and cover point figures of the
whole suite, and only its cover counts are used here.

A sixth review took the cache stashing plan, with the requirements and the
protocol notes, before any stashing RTL was written. It reported five cases,
ST-1 to ST-5, and their fixes are part of the architecture, protocol and
interface notes. The tests of these rows were written from the notes by
verifiers who did not read the stashing RTL. Their results come from
``make test`` on the sources that carry stashing (see the README), and the
message model and its bite copies from ``make model`` and ``make model-bites``.

A seventh review took the closure of stashing, with the protocol, interface and
architecture notes and the README alone, before the RTL of the closure was
merged: every offer sent from the offer pass, a stale first pass that must not
have offered, and partial writes and atomics after a failed memory read. It
reported six cases, ST-6 to ST-11. SW-1 was found by the random stash tests and
SW-2 by reading the sweep while SW-1 was mended, not by a review. The results of these rows come from ``make test`` on the
merged sources of the closure (README, Measured results).

An eighth review took the plan for forwarding to a remote socket's home node,
with the requirements and the protocol notes, before the forwarding was
specified or built. A reviewer who had no part in the plan worked cases through
two slices wired back to back, with line X homed at slice B, slice A the proxy
of its socket and gwA its gateway agent at B. It reported five cases, FW-1 to
FW-5, and their fixes are part of the forwarding sections of the architecture,
protocol, interface and register notes. FW-6 is the wait that the specification
itself had left open (protocol notes, Progress), settled after the review and
not reviewed since. The proxy is now built, and the covering tests of these
rows were written from the specification and run on the merged sources
(README, Measured results).

TB-2 is a finding of the layout flow itself, from the release run of the SF pipe.

.. list-table::
   :header-rows: 1
   :widths: 5 24 10 22 23 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
     - Result
   * - DR-1
     - An EvictDirty hands its write to the memory interface and frees its
       tracker entry. A new request reuses the slot and its read data replaces
       the line before the queued W beats leave, so the old address gets the new
       line. A back-invalidation slot fails the same way.
     - data corruption
     - A tracker or back-invalidation entry and its slot live until both W beats
       of every write they made are accepted.
     - top_victim_wready_hold (dirty victims and dirty evictions while AXI W is
       held for 3,000 cycles and new reads take slots), tracker_completion
       (EvictDirty whose write completes 300 cycles after its data)
     - both passed
   * - DR-2
     - An owner with EvictDirty pending gets a forwarding snoop for another
       agent's ReadShared and answers with data to the home. The transaction
       expected no data, drops it and never completes.
     - hang, loss of the only dirty copy
     - The evicting owner forwards a clean copy and sends its dirty data to the
       home in the snoop response. Any snoop response may carry data, and the
       slot always takes it and writes it to memory.
     - top_evict_crossing (ReadShared and ReadUnique racing the EvictDirty),
       top_mig_grant (migratory grant racing the EvictDirty), sf_pipe_basic,
       tracker_completion (forwarded ReadShared and ReadUnique answered from an
       eviction buffer), make model
     - all passed. 24 of 24 rounds of top_evict_crossing and 16 of 16 of
       top_mig_grant crossed the eviction.
   * - DR-3
     - In the Large build with more than four sharers, an agent that lost its
       copy sends Upgrade. Its coarse group bit still covers it, it gets unique
       ownership without data, and the owner's dirty data is lost.
     - data corruption
     - An Upgrade is served as an Upgrade only when the entry names the
       requester precisely, otherwise as a ReadUnique with data.
     - top_ru_upgrade (Upgrade from an agent covered by a coarse group bit over
       a dirty owner, two racing Upgrades), top_case_upgrade_after_invalidation,
       sf_pipe_basic, make model
     - all passed
   * - DR-4
     - Agent A arms its monitor with ReadExcl, agent B's far atomic updates the
       line at the home, and A's StoreExcl still succeeds and overwrites B's
       result.
     - data corruption
     - WriteUniqueFull, WriteUniquePtl, every atomic and every grant of E or M
       clear the other agents' monitors on the line.
     - top_excl, top_excl_small (StoreExcl after another agent's full write,
       partial write, atomic, ReadUnique, Upgrade and E grant)
     - both passed
   * - DR-5
     - Operation X hits a way and snoops. Operation Y, one cycle behind on the
       same set, does not yet see the way busy and picks it as a victim.
     - stale data, inclusion loss
     - Victim candidates exclude every busy way and every way that an older
       operation on the same set, one to four cycles ahead, hits, allocates or
       victimizes.
     - sf_pipe_set_conflict, sf_pipe_random (same-set issue at distances 1 to
       4), sf_pipe_distance_victim, sf_pipe_distance_hit,
       sf_pipe_distance_complete (a miss one to seven cycles behind, both
       builds), top_case_pipe_bypass_distance4, top_rs_random_victims, make
       model
     - all passed
   * - DR-6
     - A request is admitted in the cycle in which P4 picks its line as a
       victim, neither compare sees the other, and the request reads memory
       before the dirty data is written back.
     - data corruption
     - A victim picked at P4 in cycle t leaves P5 in t+1. In t+1 its line is
       compared with every entry that has not done its first pass, which
       includes a request admitted in t or t+1, and the tracker withdraws a
       marked lookup from its issue register. The line is in the admission
       compare as the P5 victim in t+1 and as a back-invalidation entry from
       t+2.
     - tracker_same_cycle_victim (victim query from one cycle before to three
       cycles after admission)
     - passed
   * - DR-7
     - WriteUniquePtl data arrives before the owner's dirty line or the memory
       data, and the later full line overwrites the merged bytes.
     - data corruption
     - The data buffer id of a WriteUnique or an atomic is sent only after every
       snoop response is in, and for an atomic only after the old line is in
       the slot. A partial write with no dirty copy goes to memory with its
       strobes.
     - top_write_unique (partial writes over a dirty owner that answers 50 to
       490 cycles late, and on a miss), top_atomic (atomics over a dirty owner)
     - both passed
   * - DR-8
     - A double-bit error hits the tag of a way that holds a modified line. The
       way is invalidated, another agent's read misses and gets stale memory,
       and the owner's later EvictDirty is treated as stale.
     - data corruption
     - The set is marked tag-lost. There every miss other than an eviction
       first broadcasts SNP_CLEAN_INVALID for its own line, and an EvictDirty
       that misses is taken with its data.
     - top_ecc_uncorrectable, top_ecc_uncorrectable_small
     - both passed
   * - DR-9
     - A way is disabled while eight agents contend for a lock line in it. The
       sweep finds the way busy, the next chained request takes it again before
       the sweep returns, and the commit never completes.
     - reconfiguration hang
     - The busy entry is flagged, and the line's next chained request waits
       until the sweep operation for the set has passed P4. Every sweep
       operation on the set renews the flag, and every flag and hold drops when
       the sweep ends, so a sweep that has left the set or ended holds no
       request. A sweep operation takes at most one back-invalidation entry,
       and the set is revisited until the pipe reports it complete.
     - top_way_disable (eight agents contend for the lines of a full set while
       way 5 is disabled, with Upgrades in flight), top_sweep_hold (eight
       agents contend for one line placed in way 5 while way 5 is disabled),
       top_sweep_hold_end (four rounds of contended lines in and beside the
       drained way of the last set of each pipe, where the sweep ends, and in
       two middle sets that it passes and leaves, the last round with the
       drain short of back-invalidation entries, then two offline sweeps past
       busy ways, the second of a sharer that answers late),
       tracker_sweep_hold (a successor held until the next pass, and let go
       when the sweep leaves the set, or ends before the head frees or while
       the successor is held)
     - all passed. In a Verilator coverage build of the same sources,
       top_sweep_hold and top_sweep_hold_end hit cover_sweep_hold_set and
       cover_sweep_hold_pass (2 and 14 times each), so the hold fired and the
       sweep came back to the set of a held request. Neither hit
       cover_sweep_hold_end, cover_sweep_flag_left or cover_sweep_flag_end, so
       no top-level test showed a hold or flag dropped because the sweep ended
       or left the set (known issue). tracker_sweep_hold hit all five.
   * - DR-10
     - A powered-down way returns random codewords, which raise fatal errors or
       create SA entries for invented addresses.
     - false fatal errors, spurious invalidations
     - Only live ways are selected, corrected and checked. A way being enabled
       becomes live when its initialization sweep finishes.
     - sf_pipe_dead_way, top_way_enable (a drained way filled with noise beside
       traffic, then enabled under traffic)
     - both passed
   * - DR-11
     - With a 32-entry write table and a 200-cycle memory, writes reach only
       0.16 lines per cycle, below live traffic plus a way drain.
     - missed target
     - 128 entries, 0.64 lines per cycle, more than AXI W carries.
     - top_way_disable (200-cycle memory), top_way_drain_load (way 9 holds
       entries in 1,280 sets, 30% of them dirty or owned, and is drained under
       saturating traffic with 80 to 200 cycles of memory)
     - top_way_disable passed, 1,784 cycles at 101.7% of the undisturbed rate.
       top_way_drain_load failed (known issue), 6,188 cycles against the
       6,000-cycle target, with 75.5% of the undisturbed rate kept. WD-1 gives
       the figures after the drain move.
   * - DR-12
     - A migratory grantee that gets dirty data is always in M, so a later snoop
       never finds it clean and the counter never decays. Read-mostly and
       spinning-waiter lines ping-pong.
     - missed target
     - The prior owner forwards the line clean (E) and writes its dirty data
       back through the home, so the grantee stays clean until it writes.
     - top_mig_grant (clean grant by SNP_UNIQUE_FWD_CLEAN, then a decay),
       top_mig_read_mostly, migratory
     - all passed
   * - SR-1
     - A far atomic, CleanInvalid, ReadExcl, or an Upgrade by a dirty owner in a
       tag-lost set comes from an agent that holds the line dirty. The requester
       is left out of the snoop targets, its dirty data is never collected, and
       memory goes stale.
     - data corruption
     - Every request except an Upgrade (or StoreExcl) served as an Upgrade
       snoops the requester like any other holder, without forwarding, when the
       entry covers it. Broadcasts include the requester.
     - top_dirty_requester (atomic from M and from O, CleanInvalid, ReadExcl),
       top_case_clean_invalid_requester, top_ecc_uncorrectable (the Upgrade),
       make model (CleanInvalid only)
     - all passed
   * - SR-2
     - On an offline commit the sweep passes a set before an admitted request of
       the agent installs a line there. The agent ends offline holding a line
       that no entry names.
     - inclusion loss, stale data
     - After the commit the agent's new requests other than evictions are
       refused. The sweep starts only when every admitted transaction of the
       agent that can install a line has completed.
     - top_case_offline_install, top_agent_offline (a ReadUnique in flight at
       the commit), make model
     - all passed
   * - SR-3
     - A late EvictDirty is taken with its data while a coarse group bit still
       covers the agent, or in a tag-lost set, and overwrites newer data.
     - data corruption
     - Eviction data is asked for only when the owner pointer names the
       evicting agent. An agent whose eviction buffer has answered a snoop sends
       the data with every byte enable clear, so the home writes nothing.
     - top_evict_coarse_late (coarse cover), top_evict_tag_lost_late (20 rounds
       of a WriteUniqueFull and the owner's EvictDirty in a tag-lost set, 0 to
       19 cycles apart)
     - both passed. In all 20 rounds of top_evict_tag_lost_late the owner sent
       its eviction data after the broadcast.
   * - SR-4
     - A dirty eviction from an agent going offline is refused, and the agent
       drops the only copy.
     - data loss
     - EvictClean and EvictDirty from the agent are accepted until its offline
       operation completes. Only its other requests get errors meanwhile.
     - top_case_offline_evict, top_agent_offline, make model
     - all passed
   * - SR-5
     - The offline sweep removes the agent from a coarse-vector entry, the group
       bit stays, and the sweep finds the same entry again forever.
     - reconfiguration hang
     - The sweep operation carries the ways already handled in the set
       (``pipe_op_t.sweep_done_ways``). Each way is handled once per offline
       sweep, busy ways stay pending, and the sweep moves on when the mask is
       full.
     - top_agent_offline (the agent is one of eight sharers of a coarse entry,
       Large build)
     - passed
   * - SR-6
     - Way enable starts the initialization sweep while the way's SRAMs are not
       yet powered, so the writes are lost and the way goes live with random
       contents.
     - false errors, invented entries
     - A power-good input per way (``way_power_good_i``). On enable the drained
       output is cleared, the slice waits for power-good, and only then starts
       the initialization sweep.
     - top_way_enable (power-good held low for 3,000 cycles after the commit)
     - passed
   * - TR-1
     - Set full but way 15 invalid. Operation A (a miss) takes way 15 at P4 in
       cycle c. Operation B, a miss on the same set one cycle behind, built its
       invalid mask at P3 in c from entries that cannot show A, so it also takes
       way 15 and A's line loses its entry. In the same way a miss one cycle
       behind a ReadShared that hits the only UX way still finds that way in its
       UX mask and back-invalidates it while the forward is on its way.
     - inclusion loss, stale data
     - The candidate masks are built at P3 and leave out every way that the
       operation one cycle ahead on the same set hits, allocates or victimizes,
       taken from its P4 result, as well as the ways of the operations two to
       four cycles ahead. P4 picks from these masks and replays the lookup
       when no candidate is left.
     - top_victim_back_to_back (the first half, second miss 1 to 6 cycles
       behind), top_victim_admit_race (the second half, the request for the
       UX line one to three cycles ahead of the miss)
     - both passed
   * - TR-2
     - AXI W is held and 15 of 16 back-invalidation entries are in use. A
       victim chosen at P4 in cycle c sees one free entry, and so does a victim
       chosen at P4 in c+1, because the first request is only taken at the end
       of c+1. The second request finds the table full after its P5 write has
       replaced the victim entry, so the victim's owner is never snooped.
     - data corruption, or a hang of requests waiting on the P5 victim
     - The free count is registered at P3. The requests that the pipe sends
       from P5 in the P3 and the P4 cycle, the other pipe's request of the P3
       cycle and the request that the other pipe's P4 operation of the P3
       cycle flagged, sweep removals included, count as taken. The pipe with
       the turn needs one free entry more than that, and the other pipe two
       while the holder has an operation in P3 or waits for an entry.
     - top_backinv_table_full (24 misses on two full sets of dirty lines with
       W held, the sets in both pipes and then in one)
     - passed. In each round 16 back-invalidations were taken and 8 misses
       waited.
   * - TR-3
     - The tracker is idle. A ReadShared of line L is admitted in the cycle in
       which P4 picks L as a victim. It matches nothing, so its lookup is taken
       by the pipe in the next cycle, the cycle of the victim query that marks
       it. The lookup reads the set after the victim's write, misses and
       allocates L while its back-invalidation is still collecting the dirty
       line. A chained request released when a sweep operation passes P4 takes
       the same path.
     - stale data, or an entry naming an agent that holds nothing
     - The victim compare, made as the victim leaves P5, marks every entry
       that has not done its first pass, the request admitted in the cycle of
       the victim choice included. The tracker withdraws a lookup from its
       issue register while its line is a P5 victim. A lookup that still
       reaches P2 while its line has a back-invalidation entry, or whose line
       an operation one to four cycles ahead victimized, is replayed.
     - top_victim_admit_race (ReadShared and ReadUnique from 3 cycles before
       to 12 cycles after the miss, and the holder's EvictDirty to 10 after)
     - passed. The racing line was the victim in 34 of 43 rounds and was served
       first in 9.
   * - TR-4
     - A busy entry gets an uncorrectable body error and is written SA. Its
       ReadUnique completes, and the tracker issues PIPE_BI_RETIRE while it
       still holds the entry to keep the chain closed. The victim query of the
       retire compares every tracker entry, marks the finished ReadUnique, and
       the ReadUnique looks up again and sends a second grant, or never frees.
     - unexpected message at the agent, or a hang
     - The victim query only marks entries that have not done their first
       pass, counting a first pass whose result arrives in the query cycle as
       not done.
     - top_ecc_busy_retire (ReadShared, ReadUnique, ReadOnce, CleanShared and
       ReadExcl holding an entry that turns SA, with a read of the line
       chained behind)
     - passed
   * - TR-5
     - An EvictDirty is retried, and its agent is then taken offline. No grant
       is sent to the agent from the commit on, so the eviction is never resent
       although evictions must be accepted until the offline operation ends.
       After the agent comes back online it still gets no grant, and the
       eviction never completes.
     - hang of the agent's request
     - Grants go on during the offline operation. A resent eviction is
       accepted and any other resend refused with err, both using up the grant.
       At completion an unused grant is reclaimed, and every request of the
       agent still waiting gets a grant that reserves no entry, so its resend
       is refused.
     - top_offline_retried_evict (the entries free during the offline
       operation in round 0 and after it in round 1, then the class must take
       six requests again), top_offline_grant (five retried agents taken
       offline, whose evictions are served and reads refused during the
       operation, one unused grant reclaimed, a grant that reserves no entry
       after a second operation, then six requests of the class admitted at
       once), make model (grants during and after the offline operation,
       without tracker capacity or the reclaim)
     - all passed. The eviction was served during the offline operation in
       round 0 of top_offline_retried_evict and refused after it in round 1.

   * - WD-1
     - Under saturating traffic from 64 agents, the drain of a way valid in
       1,280 sets took 6,188 cycles and kept 75.5% of the traffic, because
       every entry was back-invalidated and RSP in already carried one flit
       every cycle. The budget counted snoop slots and AXI W but not the
       snoop answers.
     - missed target
     - A drain moves the entry into a free way of its set in the same pipe
       pass, with no snoop, and back-invalidates only entries with nowhere to
       go.
     - top_way_drain_load (way valid in 1,280 sets, saturating load),
       top_way_drain_full (the other 15 ways at the occupancy of full private
       caches, 512 full sets), make model
     - both passed, 2,404 cycles at 78.0% and 3,956 cycles at 80.2% of the undisturbed rate. make model passed.
   * - TB-1
     - Each side of a unit border had 60% of the period, so a path between two
       units could take 120% and pass both unit runs. A path through a unit
       without a register had 470 ps in its unit run and was never timed after
       layout. The whole-slice netlist was 341 ps short from the REQ queue of
       fb_req_ingress into the tracker entries.
     - a slice whose laid-out units meet but whose whole does not
     - Output and input delays of every border add up to the period and a 10%
       wire margin (55% each way, named pairs otherwise), every path through a
       unit is registered, and a unit run of synthesis fails on a path from an
       input to an output.
     - make synth-units in both builds, make pnr in both builds
     - make synth-units met in both builds with no such path. make pnr met
       every check in 17 of 18 units. fb_sf_pipe in the Large build missed
       setup at WC by 45.0 ps (listed in the known issues).
   * - TB-2
     - The unit layouts timed every border port from the ideal clock edge,
       while the SF pipe's registers are clocked 300 to 600 ps late behind
       the tree over its macros. Every input was padded for hold by about the
       insertion delay (72,283 hold buffers against 62,933 synthesis cells in
       the Large release run), on paths that are also setup-critical, and
       every output lost the insertion delay from its budget.
     - a unit that misses setup in layout because of its constraints
     - After the clock tree, every border port is timed against the earliest
       and latest clock latency of the unit's own registers at each corner,
       with the budgets unchanged. The slice ports keep the ideal edge.
     - make pnr in both builds
     - make pnr on 5d42be6: 8 of 9 units met every check in each build, hold buffers 171,638 (Large) and 105,368 (Small) against 281,549 and 163,131 in the release runs. fb_sf_pipe misses setup at WC after stashing (known issue). Before stashing every unit of both builds met every check (timing notes, Runs before stashing)
   * - MV-1
     - Way D drains and holds line L. A ReadUnique hits D at P4 in cycle t, one
       cycle ahead of the sweep operation on the set, and is not yet in the busy
       mask. The sweep moves L into free way F, so the transaction's completion
       pass later writes D, or F is victimized while the transaction still
       holds D, and the new owner has no entry.
     - data corruption, inclusion loss
     - The draining way stays pending while it is busy or an older operation
       on the set one to four cycles ahead hits, allocates or victimizes it, as
       the free way does.
     - top_drain_move_busy_race (sweep one to four cycles behind a ReadUnique
       and a forwarded ReadShared), sf_pipe_drain, make model (the rule left out
       of a copy fails at once)
     - all passed. The pipe model with the rule left out of a copy failed at once.
   * - MV-2
     - One commit disables way D and takes agent A offline. D holds L shared
       only by A, and F is free. The visit moves L into F, marks the ways done
       and leaves the set, so A is never snooped and leaves holding L.
     - data corruption
     - The free way that takes a moved entry loses its done mark, and a moved
       entry that covers the agent keeps the set open for the next visit.
     - top_drain_move_offline (A sharer, only holder and owner of lines in the
       draining way)
     - passed
   * - MV-3
     - An entry of the draining way has an uncorrectable body. Sent to BI_DRAIN
       with the holders of the corrupt body, the real owner is never snooped
       and keeps its dirty line with no entry.
     - data corruption, missed log
     - An entry with a lost body is read as SA, is never moved, and leaves by a
       broadcast, logged like any uncorrectable body.
     - top_drain_move_ecc, top_way_drain_full (eight entries with a double-bit
       body error)
     - both passed
   * - MV-4
     - In one P5 write the move meets the write-back of a corrected way, or a
       free way with an uncorrectable tag. If the write-back wins, L is in two
       ways, and if the invalidation wins, L has no entry.
     - inclusion loss
     - The move's writes take precedence, and a way whose tag is uncorrectable
       in the same read is not a free way.
     - top_drain_move_ecc (corrected errors in the draining way, a lost tag in
       the lowest free way)
     - passed
   * - MV-5
     - If the visit that moves the last entry of a set did not report the set
       complete, each pipe would need up to 2,048 visits, 6,144 cycles at the
       reset sweep share.
     - missed target
     - A visit reports the set complete when no draining entry is left after
       its own writes.
     - top_way_drain_load, top_way_drain_full, sf_pipe_drain
     - all passed
   * - MV-6
     - The protocol notes still said that agents see SNP_CLEAN_INVALID for every
       line of a drained way, PERF17 had two definitions, and a sweep operation
       counted before it was final would count twice.
     - false error
     - The notes say a moved line keeps its holders and that which lines move
       is free. PERF17 counts BI_DRAIN back-invalidations, SA and lost bodies
       included, where the sweep operation decides.
     - top_drain_move_counters (free sets, then full sets with AXI W held)
     - passed
   * - MV-7
     - The pipe model left out sweeps and the message model has one SF way, so
       MV-1 and MV-2 fell outside both.
     - missed check
     - The pipe model has a sweep operation with a move from a draining way.
     - make model
     - passed, 3,501,885 states
   * - MV-8
     - The tag-lost mark shares its row with the PLRU state. An operation one to
       four cycles behind the one that marks a set could write the row back
       unmarked.
     - inclusion loss
     - None needed in the RTL. The bypass carries the whole row, mark included,
       and the architecture notes now say so.
     - sf_pipe_tag_lost_distance, sf_pipe_tag_lost_distance_small (an
       operation on the set one to seven cycles behind the marking one, of four
       kinds, then two misses that must still broadcast), and top_tag_lost_follow
       (a read, a ReadUnique or the holder's EvictDirty of a lost dirty line 1 to
       5 cycles behind the read that marks the set at the REQ port, then a read
       of a second lost dirty line of the set)
     - all passed. A probe on the pipe result port in the top-level run, before
       the pin registers, showed the follower 1, 2, 3, 4 and 6 cycles behind
       the marking operation.
   * - PR-1
     - The notes kept the chip enable and write enable per group of four ways.
       Bank 2 loads the shared write data registers of ways 4 to 7 with set S2,
       two cycles later bank 1 changes only way 4 of set S1, and all four macros
       of the group write S1 with the S2 entries in ways 5 to 7.
     - data corruption (inclusion loss)
     - The chip enable is kept per way, so a write touches only the ways it
       changes. Only the address and the write enable are shared per group.
     - sf_pipe_pin_share, sf_pipe_pin_share_small (a write of several ways of
       one set, then a write of one way of the same group in another bank, and
       a corrected-error write-back of one way, then every other way of the
       group read back)
     - both passed
   * - PR-2
     - With five older operations now reaching a set through the bypasses, an
       operation whose set came from an older one still acted on the error flags
       of its own read. O finds a double-bit tag error in way w, M one cycle
       behind allocates w, and Y three cycles behind O reads the old row and
       would invalidate w under M's transaction and log the error again.
     - inclusion loss
     - When the set comes from an older operation, at either bypass, the error
       flags of the operation's own read are dropped, because the older
       operation read the same or newer rows and has already acted on them.
     - sf_pipe_bypass_flags, sf_pipe_bypass_flags_small (O, M and Y as in the
       case, with an uncorrectable and with a correctable error)
     - both passed
   * - PR-3
     - The pipe model still had P0 to P6, with no PA stage, no P7 history and
       no admitted lookup, while the notes said that it checked the pipe.
     - missed check
     - The model has the PA stage, the write at P6, the P7 history and the
       admitted lookup dropped in PA. It keeps at most two transactions open,
       and the protocol notes say what that leaves out.
     - make model
     - passed on the release commit, 1,083,017 states, no error
   * - PR-4
     - The notes had an admitted lookup at a bank stall held one cycle, the
       decode of the REQ flit in cycle 1, and an initialization of 256 cycles,
       none of which holds with the pin registers.
     - notes inconsistent
     - An admitted lookup at a bank stall goes to the issue port and loses two
       cycles, the head register is decoded as it is loaded in cycle 0, and the
       pipes open one cycle after the last initialization write.
     - top_latency, top_latency_small (8 cycles to the first SNP), top_stream
     - all passed, 8 cycles to the first SNP in both builds and 0.490 lines per cycle
   * - SP-1
     - The notes had a draining way stay pending while busy even when invalid.
       The pipe reports a draining way done once its entry is invalid, even
       while a transaction holds it or an older operation just hit it.
     - notes inconsistent
     - None in the RTL. No first or completion pass writes a valid entry into a
       way that its transaction left invalid, so an invalid draining way has no
       work. The notes now say that a drain waits only on a valid busy way, and
       that the offline sweep waits on a busy way even when it is invalid.
     - sf_pipe_distance_sweep, sf_pipe_distance_sweep_small (a drain visit 1 to
       7 cycles behind a lookup that hits the draining entry, with the entry
       left valid and left invalid, and with its way held busy)
     - both passed
   * - OT-1
     - After a double-bit tag error, an agent taken offline was no longer
       snooped and its evictions were refused. A dirty line that it still held
       in the tag-lost set could then never reach memory, and another agent's
       read of that line got stale memory data.
     - data loss
     - While a set is tag-lost, a commit that takes an agent offline is
       rejected (STATUS REJECT_TAG_LOST). An offline operation that meets a tag
       loss completes with OFFLINE_TAG_LOST, and its agents stay snooped with
       their evictions accepted until they come online again or reset.
     - top_offline_reject_tag_lost, top_offline_tag_lost_in_flight and their
       Small lines (the agent holds a dirty line of the lost set, which another
       agent's read must collect, and an EvictDirty must be written),
       top_offline_tag_lost
     - all passed. Both new tests failed on the RTL before the fix.
   * - ST-1
     - X misses, a StashOnceShared names agent A, the entry becomes SC {A} and A
       gets E. A writes silently, so B's ReadShared is served stale data from
       memory without a snoop, or A's EvictDirty is completed without its
       data. Another agent's armed monitor also survives A's write.
     - data loss, broken exclusive pair
     - A StashOnceShared that grants E is recorded and treated exactly as a
       ReadShared miss: UX with owner T, every other monitor on the line
       cleared.
     - top_stash_once_shared_miss and its Small line (A accepts E and writes,
       then B's StoreExcl must fail, B's ReadShared must get A's data and A's
       EvictDirty must be written), make model, make model-bites (the copy that
       records the E grant as a sharer fails)
     - all passed, and the bite copy failed as it must
   * - ST-2
     - A write stash to A waits in its chain, A is committed offline and its
       sweep passes the set while no way is busy, then the first pass
       allocates UX for A, A accepts M and the offline operation completes
       with A holding the only copy. If ``fb_snoop`` instead filters the offer,
       no answer comes and the line hangs.
     - data loss or hang
     - T is checked at the first pass, and a first pass after the commit that
       takes T offline drops the stash. An offer that ``fb_snoop`` does not
       send is answered inside the slice as a decline.
     - top_stash_target_offline (the stash held in the chain behind a
       ReadUnique whose CompAck is delayed while A is committed offline, and a
       second round with the commit after the first pass) and its Small line,
       make model, make model-bites (the copy that offers the line after the
       offline commit fails)
     - all passed, and the bite copy failed as it must
   * - ST-3
     - A WriteUniquePtl stash misses, its data merges into the slot, and the
       later memory read writes whole flits over it. A then gets M of the old
       line and the memory write is skipped.
     - data corruption
     - A WriteUniquePtl stash sends RSP_COMP_DBID and its offer only once the
       old line is in the slot. A read error on the old line drops the stash,
       and the write goes to memory with its byte enables as strobes.
     - top_stash_ptl_slow_read (200-cycle memory, the target accepts and must
       get the merged line), top_stash_ptl_read_error (RRESP error on the old
       line, memory image and PERF21)
     - both passed
   * - ST-4
     - In the Large build an SC entry in coarse mode covers agents 8 to 11,
       agent 8 holds S, and a StashOnceShared names agent 8, which declines.
       Taking 8 out clears the group bit and uncovers agents 9 to 11, whose
       copies go stale after a later write.
     - data corruption (inclusion loss)
     - A StashOnceShared on an entry with other holders adds T only in the
       answer pass after an accept, and the tracker entry names T meanwhile,
       so a decline changes nothing.
     - top_stash_coarse_decline (Large build, a later WriteUniqueFull must
       snoop agents 9 to 11)
     - passed
   * - ST-5
     - The plan counted one more snoop round trip for an accepted stash, while
       an accept needs two fabric round trips and a StashOnce miss also a
       memory read.
     - class reservations of I/O agents sized too small
     - The cost is given as two round trips plus the read (architecture notes,
       Cache stashing).
     - top_stash_stream (a stream of write stashes and StashOnce misses from
       one agent, tracker occupancy measured)
     - passed. 161 cycles (163 since every offer leaves from its own pass) from the REQ flit to the target's CompAck for a
       write stash, 173 for a StashOnceShared miss (README, Measured results)
   * - ST-6
     - A WriteUniquePtl stash misses and sends no snoop. Read as "the offer
       pass follows at once", the offer leaves before the old line, T accepts,
       the read then fails, and T is granted M of a line with bytes of the
       failed read while the memory write is skipped.
     - data corruption
     - The notes now say in every place that the offer pass of a WriteUniquePtl
       stash waits for its old line, and that only the RSP_COMP_DBID of a
       WriteUniqueFull stash leaves at the first pass. The tracker already
       held the offer pass for the old line.
     - top_stash_ptl_slow_read, top_stash_ptl_read_error,
       top_stash_close_ptl_stash_read_error and its Small line
     - all passed
   * - ST-7
     - A WriteUniquePtl stash over a clean holder has its old line read fail,
       and its entry turns SA before the offer pass. A drop "for a reason other
       than a read error" wrote the merged line with every strobe set, so bytes
       of the failed read reached memory.
     - data corruption
     - The strobes follow the slot, not the reason of the drop: memory data
       with a read error that no snoop data replaced is never written, and the
       write takes the flits' byte enables.
     - top_stash_close_ptl_stash_read_error (dropped at the first pass and at
       the offer pass) and its Small line. SA together with a read error has no
       directed test.
     - passed
   * - ST-8
     - An Atomic misses, or hits a clean holder, and its old line comes back
       from memory with SLVERR. The operation was applied to the failed data
       and the new line written, so failed bytes reached memory.
     - data corruption
     - Without snoop data the operation is not applied and nothing is written.
       The result carries err. With snoop data the operation is applied to it
       and err is clear.
     - top_stash_close_atomic_read_error and its Small line (miss, clean owner
       answering at once and late, dirty owner), top_axi_errors,
       tracker_old_line
     - all passed. Both top-level tests failed on the RTL before the fix.
   * - ST-9
     - A stash lookup is in the pipe when an older miss victimizes its line.
       If that stale pass acted, it would allocate an entry, clear monitors and
       send the offer, and the tracker would drop the result.
     - protocol error
     - The pipe replays such a lookup (victims of P4 to P6 and the
       back-invalidation entries at P2, the P4 victim at P3), and a replay
       acts on nothing. No first pass sends an offer, so even a stale pass that
       the tracker's own check catches has sent none. The tracker asserts it.
     - top_stash_close_victim_full, top_stash_close_victim_once_shared,
       top_stash_close_victim_once_unique and their Small lines (102 rounds
       each, the stash 1 to 9 cycles behind the miss), tracker_stash
       (stale_pass case), make model and make model-bites (pipe model, the
       copy that offers from the first pass fails)
     - all passed. No run at the ports has shown a stale pass that acted.
   * - ST-10
     - A stash is admitted in the cycle its line is chosen as a victim, its
       speculative read data is dropped, and the lookup after the release makes
       no read of its own, so the offer pass or the grant waits forever.
     - hang
     - A dropped read counts as none. The tracker applied a drop in the cycle
       of the read's return too early and kept the dropped data. The drop now
       follows the return, and the read error goes with the data.
     - tracker_dropped_read and its Small line (read return before, after and
       in the cycle of the victim)
     - passed
   * - ST-11
     - A WriteUniqueFull stash that misses reads nothing and snoops nobody, so
       its offer is its first SNP. From the offer pass it leaves one trip
       through the issue port and the pipe later than from the first pass.
     - latency target
     - None in the design. The figure is measured and listed as a known issue.
     - top_stash_mix_latency and its Small line
     - failed as listed: 16 cycles to SNP for stashes, 8 for every other
       request, 4 to AR
   * - SW-1
     - Random traffic on 30 lines of one set while an agent goes offline. A
       way that the sweep found idle and clean of the agent was not marked
       done, so every later visit judged it again and found it busy with a new
       transaction. The set never came back complete in 1,040 visits, and the
       offline operation waited until the traffic stopped.
     - hang of a reconfiguration under traffic
     - A live way found not busy and not covering the offline agents joins the
       done mask of the set. A bound under traffic that stays on one set needs
       the flagged transaction to keep the way until the next visit, which is
       not built (README, Known issues).
     - top_stash_mix_random, top_stash_mix_random_s12 and their Small lines
       (every offline operation must complete while the traffic runs)
     - all passed
   * - SW-2
     - An entry turns SA while the back-invalidation port is taken, so it is
       not broadcast at once and stays SA. Agent X holds its line dirty and is
       taken offline. The sweep took only entries whose body names X, the SA
       body names nobody, and the operation completed with X's dirty line
       still in X's cache.
     - data loss
     - An SA entry is offline work of every offline sweep, taken whole by a
       broadcast back-invalidation (BI_OFFLINE), and its way is written I.
     - top_offline_sa_entry and its Small line (an SA entry written by the
       backdoor over a line that X holds in M)
     - both passed, and both failed on the RTL before the fix
   * - FW-1
     - A holds X in SC {a1, a2}, socket S. b1's ReadUnique makes B snoop gwA,
       while a1's Upgrade at A takes the Upgrade row (snoop a2, grant E
       without data, UX a1) and sends the socket's Upgrade. The link snoop
       passes it and invalidates a1, B serves A's Upgrade as a ReadUnique with
       data, and A still answers a1 with RSP_COMP E, so a1 writes a line it
       does not hold and b1's write is lost.
     - data loss
     - Link first. A transaction that needs the link sends only its link
       request, decides and writes nothing, and makes its first pass on the
       entry as it stands once the answer is in. A link snoop passes only such
       a transaction, or one with only its own link requests left.
     - two_upgrade_pass and its Small line (two slices, a1's Upgrade crossing
       b1's ReadUnique at every offset of a sweep, both outcomes reached),
       top_lsnp_pass_upgrade (a link SNP_UNIQUE passing a link-first
       Upgrade), tracker_link, make model
     - all passed in make test on the merged sources. make model-bites (last run when the link model was written): the
       link model copy that grants before the link answer (link_first) fails
   * - FW-2
     - a1's ReadShared misses at A, takes the miss row (UX a1, grant E) and B
       grants S, which is passed to a1. A's entry still says UX, so a2's
       ReadUnique is served inside the socket by a forward from a1 while b1
       reads its S copy. A link E granted to a ReadExcl would also let a1
       write without clearing a2's monitor.
     - coherence broken
     - The first pass after the link answer writes the entry and the socket
       state from the grant, and the requester's grant is capped by its row
       (S for ReadExcl, S or E for ReadShared).
     - top_link_answers and its Small line (each link grant against each
       local request), sf_pipe_remote, make model
     - all passed in make test on the merged sources. make model-bites (last run when the link model was written): the
       link model copy that writes the entry from the local row
       (link_grant_cap) fails
   * - FW-3
     - (a) A's link-snoop entries are full, A stops returning LSNP credits,
       B's next snoop to gwA blocks the head of B's one SNP output, and B's
       link snoops wait in the same way on A's SNP output, which holds a
       snoop to gwB. (b) With no reserve, each slice admits 96 requests for
       the other's lines, both trackers are full and neither admits the
       other's link requests.
     - deadlock
     - The proxy sinks LSNP without condition into a queue as deep as the
       remote home's tracker and back-invalidation entries (112, Small 64),
       and the home admits gateway requests into reserved tracker entries
       that transactions of remote lines never take.
     - two_link_fill and its Small line (two slices, both trackers filled with
       remote requests and link snoops flooded to both gateways, up to 34
       link snoops open at once), top_lsnp_gateway_reserve
     - all passed in make test on the merged sources. make model-bites (last run when the link model was written): the
       link model copy that takes a link snoop only while its line is quiet
       (link_snoop_pool) deadlocks. The gateway reserve is not modelled
   * - FW-4
     - a1 arms its monitor on the remote lock line X with ReadExcl, its copy
       leaves and the socket evicts X, b1 takes the lock at B without a snoop
       of socket A, and a1's StoreExcl then gets the line unique with its
       monitor still armed.
     - exclusive pair not atomic
     - Every local monitor on a remote line is cleared when the socket state
       goes to I.
     - two_monitor_evict and its Small line (a1's StoreExcl after the socket
       eviction and b1's write), top_lsnp_monitor, link_path cases of the
       link bench (monitors cleared by a back-invalidation's eviction)
     - all passed in make test on the merged sources. make model-bites (last run when the link model was written): the
       link model copy that leaves monitors armed (link_monitor_clear)
       fails
   * - FW-5
     - B waits for gwA's CompAck on X and for A's answer to a snoop on Y when
       A is reset, so B's chains on X and Y never close.
     - deadlock
     - Two linked slices are reset together, and their link ports take
       nothing and return no credit until both have initialized.
     - two_joint_reset and two_joint_reset_together with their Small lines
       (both slices reset in mid-traffic, released 300 cycles apart and
       together, remote lines accessed from the first cycle after reset)
     - all passed in make test on the merged sources. two_joint_reset failed
       once in the Verilator build with a stale grant on an earlier merge and
       is listed until it is run there again. Not modelled
   * - FW-6
     - A's back-invalidation entries all hold socket evictions of lines homed
       at B. Link snoops made them stale, and at B each waits in its line's
       chain behind a request that missed and waits for a back-invalidation
       entry, while B's entries hold stale evictions waiting at A in the same
       way. A transaction of a remote line whose entry a passing link snoop
       emptied likewise keeps its way while it waits for the other home.
     - deadlock
     - The home answers every EvictClean, EvictDirty and WriteClean queued
       behind a miss that waits for a way or a back-invalidation entry at
       once (RSP_COMP, no change, entry freed). A link-first transaction gives
       up its way when a passing link snoop writes the entry I. Excluded
       outside tag-lost sets only.
     - top_chain_backinv_full, top_chain_ways_busy, top_chain_entries_free,
       top_chain_release_race, top_chain_random, top_chain_waits and
       top_chain_tag_lost with their Small lines (the early answer at one
       home), tracker_early, tracker_early_unlink; two_link_fill,
       two_random_victims and two_random_s2 (two slices); no test checks the
       emptied way of a link-first transaction on its own
     - Early answer: all passed in make test, and the first four failed on
       the RTL before the rule. The rule adds no state to the message model
       (565,506 states with and without it) and its bite copy
       early_answer_own_back_inv fails. The cycle itself is argued in the
       protocol notes (Progress) by reading and not modelled, because the link
       model has one line and one slice pair. The way release is built in the
       tracker. The two-slice tests passed in make test on the merged sources

The protocol model also found two faults outside this review, both in the
agent offline operation.

* The operation could complete while a victim back-invalidation allocated
  before the sweep was still snooping the agent. The operation now also waits
  for every back-invalidation in flight when the sweep passes its last set.
  The directed test top_case_offline_victim_snoop passed in the run above.
* The sweep could pass a way that another agent's CleanInvalid had just written
  I while its snoop to the offline agent was still on its way. A transaction now
  holds its way until it completes, and the sweep leaves a busy way pending even
  when it is invalid. The directed test top_case_offline_cleaninvalid_snoop
  passed in the run above.

Both are checked by ``make model``, which passed in the run above.

SR-3 is covered for the coarse group by top_evict_coarse_late, in which a
reader's snoop crosses the EvictDirty of an owner whose sharer record has gone
coarse, and the late eviction must get RSP_COMP with no data. In
top_evict_tag_lost_late the owner's entry is lost to a double-bit tag error, a
WriteUniqueFull broadcasts and empties the eviction buffer, and the eviction
that follows misses and gets RSP_COMP_DBID. The final memory image and a later
read must hold the written line. The protocol model leaves out coarse groups
and tag-lost sets.
