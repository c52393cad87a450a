Verification
============

We verify the slice at two levels. A top-level testbench drives the whole
slice through its agent channels, AXI and APB ports and checks every message
against a C reference model. Unit testbenches drive the SF pipe, the tracker
and the small combinational blocks on their own ports. Two protocol models,
run by ``make model``, check the message protocol and the SF pipe ordering
and are described in the protocol notes.

``make model-bites`` checks that the message model bites. It runs copies of
the model, each with one rule taken out by a sed script in ``model/bites``
(deliberate test bugs, listed with their results under Model checking in the
protocol notes), and fails unless every copy fails. A script that no longer
matches the model fails the target too, so a change to the model that moves a
rule must bring its script along.

Every test runs in the simulator under ``make test`` and is built with
Verilator under ``make test-verilator``. A test passes when the simulator
exits 0 and the log holds ``TEST PASSED: <name>``. Tests that fail for a known
reason are listed in ``dv/tests/known_issues.txt`` and keep running.

Each line of the known-issues list is one entry, and its first word gives the
kind:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Line
     - Read by
   * - ``test <name> <simulator> <build> "<pattern>" <reason>``
     - ``scripts/run_tests.py``
   * - ``note <name> <reason>``, a weakness that no test shows
     - nobody, it is kept for the record
   * - ``cover <point> <reason>``, a cover point left at zero
     - ``scripts/coverage.py``
   * - ``coverage <coverage-line|coverage-branch|coverage-cover-points> <reason>``
     - ``scripts/coverage.py``
   * - ``mutant <id> <reason>``, a row of the mutant table that survives
     - ``scripts/mutants.py``

A test entry holds for one simulator and one build. The simulator is
``simulator`` for the runs of ``make test`` and ``make mutants``, and
``verilator`` for those of ``make test-verilator`` and ``make coverage``. The
build (``large`` or ``small``) must be the one the test runs in. A test that
fails in both simulators has two entries. The pattern is a Python regular
expression in double quotes, and it must match the first failure line of the
log: the first line that starts with ``TEST FAILED``, ``FAIL``, ``ERROR`` or
``FATAL``, with or without a ``%``. A listed test counts as a known failure
only when it fails and that line matches, and it is then printed on a line of
its own starting with ``KNOWN``. A listed test that fails in any other way, or
that passes, counts as failed, so a stale entry fails the run until it is taken
off. An entry that names no test, names the wrong build or cannot be read fails
the run as well. ``make mutants`` runs its tests without the list.

Top-level testbench
-------------------

The testbench (``dv/tb``) instantiates ``fb_home_slice`` in the Large build, or
in the Small build when the test line carries ``+define+FB_BUILD_SMALL``. The
clock period is 10 time units, and reset is released after 10 cycles. Inputs
change at the falling edge, and outputs are sampled one time unit later.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Part
     - Role
   * - Reference model (``dv/model/fb_ref_model.c``, over DPI-C)
     - Keeps the current value and every agent's state of each line, the memory
       image, the exclusive monitors, each outstanding request and each stash
       with its offer. It checks every grant, forward, snoop, response,
       eviction, atomic result, stash offer, answer and stash grant as it
       happens, and the final memory image at the end.
   * - Agent models (``fb_agent``, one per agent)
     - A MOESI cache with an eviction buffer per line, following the agent
       rules of the protocol notes. Agents answer snoops (after
       ``snoop_delay`` cycles when a test sets it), send CompAck, resend retried
       requests on a credit grant and write one 64-bit word per store. Traffic
       modes are idle, random, streaming and mixed. In random and mixed
       traffic, 3% of the random steps (``+wclean_pct``) send a WriteClean of
       a line the agent holds in M or O.
   * - Fabric (``fb_fabric``)
     - Carries the six channels with their credits, holds input flits back
       (``+in_bp_pct``), delays output credit returns (``+out_bp_pct``) and can
       withhold the credits of one channel. It carries the owner-to-requester
       data of direct transfer after ``+fwd_delay`` cycles.
   * - AXI memory model (``fb_axi_mem``)
     - Answers reads and writes after ``+mem_lat_min`` to ``+mem_lat_max``
       cycles, in any order across ids and in order within one id, with
       ``+axi_ready_pct`` ready. It can hold WREADY and answer SLVERR on chosen
       reads or writes. Completed bursts survive a slice reset.
   * - APB driver (``fb_apb``)
     - Reads and writes registers, and reports an error for a transfer that
       does not take exactly one wait state.
   * - Port checks (``fb_tb_checks``)
     - Concurrent assertions on the pins, listed below.
   * - SF backdoor
     - Reads and writes rows of the SF macro models by pipe, bank, way and row,
       for error injection and for filling a drained way with noise.

Checks
~~~~~~

The reference model fails the test on any of these:

* data of a grant, a forward, a snoop response or an eviction that differs
  from the line's current value,
* a granted state that the request type does not allow, M from the home other
  than the grant of an accepted write stash, or a grant that breaks single
  writer or multiple readers,
* a forwarding snoop that names no outstanding request of a fitting type,
* a request served that must be refused (malformed, from an offline agent,
  or for a line of an enabled map range), or a request refused that must be
  served,
* a StoreExcl that succeeds after its monitor was cleared,
* an atomic result with other byte enables than the old value's lanes, or a
  wrong old value,
* eviction data with byte enables set after a snoop took the line, or clear
  when no snoop did,
* a WriteClean answered RSP_COMP while its writer holds M or O, or
  RSP_COMP_DBID while the writer holds S, and WriteClean data whose enabled
  bytes differ from the line's current value,
* a stash offer that no admitted stash of its line, target and kind can own,
  or whose stash must be dropped (the target is the requester, is offline or
  has its stash enable bit clear at admission),
* an accept from a target that holds the line, has it in its eviction buffer
  or has a request outstanding for it,
* a stash grant in a state that the stash does not allow, with stale data, or
  of a write stash before the writer's data,
* a memory write that carries the data of an accepted write stash before its
  target gave the line back,
* a stash response that names another slot than the stash's offer, or a slot
  on which an offered stash still waits for its answer or grant,
* a later request on the line served while an older stash's offer is still
  unanswered or its grant still due,
* at the end, after every agent has evicted everything, a line still held or a
  memory line that differs from its current value.

The port checks count every rule broken and fail the test at the end:

* no valid or credit output during reset, and no input credit in the 256
  cycles of SF initialization,
* no flit without a credit in either direction, and never more input credits
  out than ReqCredits, RspInCredits and DatInCredits,
* no unknown control output after reset,
* AXI AR, AW and W held stable until ready, and APB access phases in order.

The memory model also fails a burst that is not one 64-byte line of two beats.
A cycle watchdog ends a run with requests outstanding and no port activity for
20,000 cycles (``+idle_limit``), and any run past 400,000 cycles
(``+max_cycles``).

Stash offers
~~~~~~~~~~~~

The model matches each offer to its stash by slot. The offer carries the slot
of its stash's transaction, which the requester's RSP_COMP (StashOnce) or
RSP_COMP_DBID (write stash) names as well (interface notes, Flit fields). The
two can reach the agents in either order, so an offer is held, with its answer
and grant, while more than one stash can own it. A stash can own an offer when
it was admitted before it, has the offer's line, target and kind, has had no
offer yet, and its response has named the offer's slot or has not come yet.
These events leave stashes out:

* a response that names another slot,
* a grant state that the stash does not allow, or a write stash grant before
  that stash's write data,
* a later request served on the line, which shows that the owner is older.

An EvictClean, EvictDirty or WriteClean answered RSP_COMP does not count as a
later request served, because it may be answered ahead of a miss that waits
for a way or a back-invalidation entry, a stash among them (Evictions behind a
waiting miss). The model counted it before, and on the RTL with the early
answers and WriteClean in the random traffic, top_stash_random_s9 and
top_stash_mix_random_s14_small failed with an offer that fit no open stash. In
the first, a StashOnceShared of agent 5 (sent at cycle 5,151) was still open
when a stale WriteClean of agent 42 for the same line (sent at cycle 5,850)
got RSP_COMP at cycle 5,946. The model dropped the stash, and its offer came at
cycle 5,967. Both tests pass with the change.

As for every request, the model takes a stash's response to leave while the
stash is served, so the first response that names the slot of a held offer is
its owner's. Once one stash is left, the model checks its drop rules and
applies the offer, answer and grant to it. Monitors are updated at the offer,
for the kinds that can still own it.

One order cannot be told apart at the ports. A stash dropped at its first pass
after its response named slot s is followed by a younger stash of the same
line, target and kind, which takes s, sends its offer and has it answered
before its own response comes. The offer then fits both stashes, and later
messages fit either reading. The model gives it to the older stash unless that
one must be dropped, because that reading also allows a later offer to the
younger one.

The model matched an offer to the oldest open stash of its line and target
before it had the slot. top_stash_random_s10_small failed on that: a
StashOnceUnique of agent 7 to itself got its RSP_COMP on slot 9 and was
dropped, and the offer of a younger write stash to agent 7 came on slot 0
before that write's RSP_COMP_DBID, so the model gave the offer to the dropped
stash and reported an offer that had to be dropped.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Directory
     - Tests
     - What the bench does
   * - ``sf_pipe``
     - sf_pipe_basic, sf_pipe_set_conflict, sf_pipe_random, sf_pipe_dead_way,
       sf_pipe_ecc, sf_pipe_requests, sf_pipe_bi_full, sf_pipe_drain, the
       distance tests, sf_pipe_tag_lost_distance, sf_pipe_admit,
       sf_pipe_pin_share, sf_pipe_bypass_flags, sf_pipe_stash,
       sf_pipe_stash_random and sf_pipe_write_clean. The Small build runs
       sf_pipe_basic_small, sf_pipe_random_small, sf_pipe_drain_small and a
       ``_small`` line of each distance, tag-lost, admission, pin sharing,
       bypass flag, stash and WriteClean test.
     - Drives the three issue ports and the admitted source, and plays the
       ingress, the tracker, back-invalidation, the other pipe and the sweep
       engine around one pipe (as pipe 1). A directory model checks each result
       (hit way, prior state, victim class, replay cause, snoop targets, error
       events) and the P5 back-invalidation request against the free entries,
       and an audit reads every entry back at the end. Described below.
   * - ``tracker``
     - tracker_basic, tracker_chain, tracker_same_cycle_victim,
       tracker_completion, tracker_rsp_merge, tracker_random_11 to 13,
       tracker_early and tracker_early_unlink, with ``_small`` lines of both
     - Plays every unit around the tracker, with planned pipe results, snoop
       summaries, memory and credits. It checks chain order, speculative reads,
       hazards against back-invalidation, slot reuse, the RSP out port and that
       every entry is freed. An eviction answered before any pass must sit
       behind an older request of its line whose last result was a miss
       replayed for a way or a back-invalidation entry. tracker_early has such
       a head with EvictClean, EvictDirty, WriteClean and reads behind it, for
       both replay causes, and with no early answer for a head that hit, a
       tag-lost set and a victimized line. tracker_early_unlink frees the
       answered entry right behind the head, in the middle and at the tail of
       its chain, and admits a request of the line in the cycle the tail frees.
       tracker_write_clean and its ``_small`` line
     - Plays every unit around the tracker, with planned pipe results, snoop
       summaries, memory and credits. It checks chain order, speculative reads,
       hazards against back-invalidation, slot reuse, the RSP out port and that
       every entry is freed. Eviction data is sent only to a slot that the
       tracker names as expecting it. tracker_write_clean runs a WriteClean
       answered RSP_COMP_DBID, with a ReadShared behind it on the line and the
       memory write held back, which must make exactly one write with strobes
       after both flits and ask for no CompAck, and then a stale WriteClean,
       which must get RSP_COMP and write nothing. The random tests send
       WriteClean among the evictions.
   * - ``tracker``
     - tracker_clean and its ``_small`` line
     - Directed cases with planned pipe results. A CleanShared and a
       CleanInvalid on UX whose owner returns dirty data, and a CleanShared
       miss in a tag-lost set whose broadcast returns data, have the memory
       write refused for 20 cycles and its completion (both W beats accepted)
       held back for 20 more. RSP_COMP must come only after that completion.
       Without snoop data the same requests get RSP_COMP and write nothing. A
       forwarded CleanShared and CleanInvalid of a remote line with a dirty
       local owner must leave on LREQ only after the data of the WriteClean or
       EvictDirty has left, and get RSP_COMP only after the link RSP_COMP.
   * - ``mem_if``
     - mem_if_cancel_beat, mem_if_repark, mem_if_read_behind_queued_write,
       mem_if_random, mem_if_aw_ahead, and the Small build runs
       mem_if_random_small and mem_if_aw_ahead_small
     - Plays the tracker, the data buffer and an AXI memory around
       ``fb_mem_if``. It checks that no read or second write of a line is
       issued while a write of that line taken before it has no B, that each
       read returns the line memory held at its AR and completes once, dropped
       exactly when cancelled, that no beat taken at or after a cancel reaches
       the data buffer, the W data and strobes of each write, the error events
       and the counters. A write taken in the cycle a read is loaded into AR may
       go either way. In every test, AW handshakes may lead WLAST handshakes by
       at most six. mem_if_aw_ahead holds WREADY low from reset while both
       ports offer writes, and needs exactly six AW handshakes, the seventh at
       least three cycles after the first WLAST, and every write done in AW
       order with its data in memory. It then stalls a line between its beats
       (six, and the seventh only after that line's WLAST) and refuses the W
       reads of the data buffer (four).
   * - ``sharer_enc``
     - sharer_enc
     - Checks add, remove, named, covered and expand against a model of the
       sharer field, on random fields and a 200,000-step random walk (Large
       build only).
   * - ``migratory``
     - migratory
     - Every counter state, mode and event combination against a reference.
   * - ``secded``
     - secded
     - The check matrix, and every single and double flip of fixed and random
       words at data widths 24, 34 and 39.
   * - ``atomic_alu``
     - atomic_alu
     - Every operation, size and aligned offset on corner values, and 20,000
       random cases.

SF pipe bench
~~~~~~~~~~~~~

The bench does not look inside the pipe. It learns the P0 cycle of every op
from its result, which leaves P4 five cycles after P0 (a sweep result leaves
P5), and of an admitted lookup from ``admit_taken_o``. Probes bound to the way
and PLRU macro models note every read and write. From these it checks every
cycle that:

* the macros read the row of the op at P0 at the end of the next cycle (PA),
  and only the op in P6 writes them, on its own row,
* each cycle an accepted op waits has a cause, either an op of a source ahead
  of it at P0, a P5 write of its bank or, for an op of the issue ports, its
  capture cycle and the op accepted before it on its port, and a sweep op lets
  no more lookups ahead than its share,
* an admitted lookup is taken exactly when it is a candidate and no other
  source took P0, and one taken while not clear leaves no result, write,
  snoop or monitor update.

The directory model applies the ops at P4 in their order, so each op is
checked against the directory left by every older op. A victim must come from
the candidates left by the busy mask of its P2 and by the ways that older ops
on the set one to four cycles ahead hit, allocated or victimized, invalid ones
first and then UX ones. A lookup must replay when its line was victimized one
to four cycles ahead or is under back-invalidation at P2, or when it needs a
way and no candidate is left, and for no other cause but a full
back-invalidation table. A sweep op moves an entry into the lowest free way
under the same rule. A draining way that holds a valid entry must stay pending,
and be flagged in the sweep op's P4 cycle, while it is busy or an older op one
to four cycles ahead touched it. An invalid draining way must be reported done
at once, busy or not, and the set complete once no draining entry is left.

The directed tests below offer a younger op 1 to 7 cycles after an older op on
the same set and check the cycle in which it reached P0. An op offered six
cycles behind on the bank of the older op meets its P5 write and must reach P0
exactly one cycle later. Each round also checks the outcome it was built for,
such as which way the younger miss took or a hit in the way an entry moved to.
Every test has a ``_small`` line for the Small build.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - sf_pipe_distance_victim
     - A ReadShared miss behind a miss that victimizes the only UX way of a full
       set and completes at once, the same with the older transaction holding
       its way, a miss that takes the only invalid way, and a lookup of the
       older miss's victim line, which must replay.
   * - sf_pipe_distance_hit
     - A ReadShared miss behind an Upgrade that turns an SC way UX, an
       EvictClean that leaves it invalid, and an Upgrade that holds its way.
   * - sf_pipe_distance_complete
     - A ReadShared miss behind the completion pass of a ReadOnce that leaves a
       UX entry I, or SC while another way is UX.
   * - sf_pipe_distance_move
     - A lookup of the moved line, and a miss, behind a sweep op that moves a UX
       entry out of a draining way into the only free way.
   * - sf_pipe_distance_bank
     - A miss on the same row, on another row of the same bank and on the same
       row of another bank, behind a miss that writes its bank. Only the first
       two wait, and only when offered six cycles behind.
   * - sf_pipe_distance_sweep
     - A drain sweep op behind a lookup that hits the draining entry: a
       ReadShared that forwards, the owner's EvictDirty (completing at once, or
       holding the way for 100 cycles), and a ReadUnique of another agent
       (completing at once, or holding the way). The first visit must keep a
       valid way pending and flagged when the lookup is one to four cycles
       ahead or the way is busy, pass it otherwise, and report the way left
       invalid by the EvictDirty done at every distance.
   * - sf_pipe_tag_lost_distance
     - An op on the set behind the one that finds an uncorrectable tag (a hit,
       or a ReadOnce miss): a ReadShared of the lost line and a ReadOnce miss
       broadcast SnpCleanInvalid, the owner's EvictDirty of the lost line is
       taken with its data, and a miss whose only invalid way is the one
       invalidated for its tag takes it from five cycles behind on. Two later
       misses must still broadcast, and the tag error is logged once, fatal.
   * - sf_pipe_admit
     - Admitted lookups taken in their admission cycle, offered while an issue
       port lookup or a completion pass waits at P0, together with a sweep op,
       in the cycle of a P5
       write of their bank or of another bank, for the other pipe and with no
       free tracker entry. Requests that matched a chain or a
       back-invalidation are dropped in PA with the set's macro rows unchanged,
       and a miss one to five cycles behind takes the way the dropped lookup
       would have taken. The same lookup from the issue port and as an
       admitted request on two sets with the same history give the same
       result, snoop, monitor update and victim. Random traffic ends the test,
       first alone and then with way drains.
   * - sf_pipe_pin_share
     - Two sets of one row, S2 in bank 2 and S1 in bank 1, with ways 4 to 7
       valid and different. A miss in S2 that can only take way 5 and finds a
       flipped bit in ways 4 and 6 writes three ways of the group. 1 to 6
       cycles later an Upgrade writes way 7 of S1, or in the second variant an
       EvictClean that misses writes back a flipped bit in way 6 of S1. The
       macro rows of both sets are then read through the probes, and only the
       changed entries may differ from before, corrected ways included. An
       audit reads every entry at the end.
   * - sf_pipe_bypass_flags
     - O, a ReadOnce miss, finds an uncorrectable tag (variant 0) or a flipped
       bit (variant 1) in way w of a full set. M misses one cycle behind with
       only w allocatable. For the flip M must take w on its first pass. For
       the lost tag O changes w, so M must replay as all busy and take w later.
       Y, a ReadOnce miss 3 to 5 cycles behind O, reads the bad row before O
       writes it. Y must not write w, the error must give exactly one event
       (and one corrected way and one PERF15 event for the flip), and a
       forwarded read of M's line must later hit w and find it there at its
       completion pass.
   * - sf_pipe_stash
     - Each write stash and StashOnce on a miss, SC, SD, UX, SC with six
       sharers and SD with five (both coarse in the Large build) and SC from a
       ReadExcl, with
       the target outside the entry, covered only by a group bit, named, and
       equal to the requester, answered by an accept or a decline. Then drops
       by a clear enable bit, an offline target and a tag-lost set, a tag loss
       and an uncorrectable body before the offer pass, an SA hit at the first
       pass, a partial write stash whose old line had a read error, the
       monitors that a write stash and a StashOnceUnique clear, and the
       migratory fields that a stash over a migratory grantee keeps. The bench
       plays the tracker's offer pass and answer pass, and sends an answer
       pass now and then where the protocol notes ask for none. Each result is
       checked against the stash rows of the protocol notes (verdict, grant,
       offer job, entry, monitor update, response and memory fields), and the
       offer and drop counters one cycle after P4.
   * - sf_pipe_stash_random
     - Random traffic of every request type with 30% stashes, random targets
       and enable bits, chains and migratory mode on, checked as above, and an
       audit at the end.
   * - sf_pipe_write_clean
     - One WriteClean at a time from the UX owner, the SD owner (once with four
       sharer pointers, so that the owner joining them turns the Large field
       coarse), a sharer of SD and of SC, an agent that only a group bit
       covers (Large), a stale owner after another agent's ReadUnique, a miss,
       and two misses in a tag-lost set (the first finds the uncorrectable tag
       in its own read). Each answer is checked against the WriteClean rows of
       the protocol notes (RSP_COMP_DBID with data from the requester, a
       strobed memory write and no entry change for UX, SC with the owner as a
       sharer for SD, no way taken in a tag-lost set, RSP_COMP otherwise),
       with no snoop, monitor update, CompAck or completion pass. A later
       request on each line and an audit check the entry left behind. The
       random traffic of sf_pipe_requests, sf_pipe_comp_answer and
       sf_pipe_stash_random also sends WriteClean, mostly from the owner.

Tests by feature
----------------

Every top-level test below ends by flushing all agents and checking the memory
image, so that check is not repeated in the table. Random tests run 3,000
operations of 64 agents (16 for ``_s3``) over 24 lines in 3 sets unless the
test line says otherwise.

Reads, evictions and victims
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - top_rs_basic
     - ReadShared on a miss (E, no snoop), on a UX line (one SnpSharedFwd,
       forwarded S) and on an SC line (no snoop).
   * - top_rs_states
     - ReadShared from every entry state, and the owner's kept state (S or O).
   * - top_evict
     - EvictClean and EvictDirty from UX, from the SD owner and from SC
       sharers, and that the next reader gets E.
   * - top_evict_crossing
     - 24 rounds of an EvictDirty crossing another agent's ReadShared or
       ReadUnique, at spacings of 0 to 7 cycles. Fails if no round crossed.
   * - top_victim
     - Eight more dirty lines than the set has ways force back-invalidations,
       then every line is read back.
   * - top_victim_wready_hold
     - As top_victim with WREADY held for 3,000 cycles while dirty evictions
       and new reads reuse slots.
   * - top_victim_admit_race
     - A set of 15 clean shared lines and one dirty unique line, so the next
       miss must take the unique line. A ReadShared, a ReadUnique or the
       holder's EvictDirty of that line follows the miss at one offset per
       round, from 3 cycles before to 12 after (10 for the eviction), across
       the victim choice about six cycles after the miss. Each round checks the grant
       and kept states of the order it took, the number of back-invalidation
       snoops, that no line sits in two ways, and that unique reads of all 17
       lines pass the model. Fails if the offsets did not straddle the victim
       choice.
   * - top_victim_back_to_back
     - Two misses on a set with one free way, 1 to 6 cycles apart. The second
       must take exactly one victim, no line may sit in two ways, and unique
       reads of all 17 lines pass the model.
   * - top_backinv_table_full
     - With WREADY held, 24 misses on two full sets of dirty lines need more
       victims than the 16 back-invalidation entries. Fails unless the table
       filled and some misses waited. Every miss must then get E, each with
       one back-invalidation, and unique reads of every line pass the model.
   * - top_rs_random, top_rs_random_s2, top_rs_random_s3
     - Random ReadShared, ReadUnique, Upgrade, stores and evictions with input,
       output and AXI backpressure and 80 to 200 cycles of memory latency.
   * - top_rs_random_victims
     - The same traffic on 40 lines of one set, so victims are frequent.

Request types
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - top_ru_upgrade
     - ReadUnique on a miss, over a dirty owner and over sharers. Upgrade from
       a sharer and from an O owner without data, two racing Upgrades, and an
       Upgrade from an agent covered only by a coarse group bit, which must get
       data (Large build).
   * - top_read_once_clean
     - ReadOnce on a miss and over M and O owners, CleanShared, CleanInvalid,
       both on a miss, and ReadOnce or CleanShared chained behind a ReadUnique.
   * - top_read_once_targets, top_read_once_targets_small
     - The exact snoop targets of a ReadShared and a ReadUnique after a
       ReadOnce or CleanShared whose owner kept S, kept E, or was the
       requester, as the completion pass leaves the entry.
   * - top_write_unique
     - Full and partial WriteUnique on a miss, over a dirty owner and over
       clean sharers, and 12 partial writes over an owner whose snoop answer
       comes 50 to 490 cycles late.
   * - top_write_ptl_one_flit
     - WriteUniquePtl on a miss and over two clean sharers, with every byte
       enable in flit 0 or every byte enable in flit 1, each read back.
   * - top_excl, top_excl_small
     - ReadExcl and StoreExcl success, one winner of two, a failed StoreExcl
       after each clearing request of another agent, and a StoreExcl with data
       after another agent's CleanInvalid.
   * - top_atomic
     - Every atomic operation at both sizes from a miss, over a dirty owner,
       over a sharer and from a dirty requester, then two misaligned operands
       that must be refused with ERR_REQ_MALFORMED.
   * - top_dirty_requester
     - Atomic, CleanInvalid and ReadExcl from an agent that holds the line in
       M or O, followed by another agent's read.
   * - top_all_random, top_all_random_s6, top_all_random_s7
     - Mixed traffic of every request type on top of the random traffic.
       top_all_random_s7 leaves out atomics.

Migratory sharing
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - top_mig_grant
     - Threshold 1: a migratory grant by SnpUniqueFwdClean, a clean grantee,
       one decay, MIG_GRANT and MIG_DECAY counts, and 16 rounds of the grant
       racing the owner's EvictDirty.
   * - top_mig_lock_handoff, top_mig_lock_handoff_small
     - Messages per handoff of a lock among 8 agents with the detector off and
       on.
   * - top_mig_read_mostly
     - Messages on read-mostly lines and a spinning lock, same step list with
       the detector off and on.

Performance counters
~~~~~~~~~~~~~~~~~~~~

Each phase starts once the slice is quiet, clears every counter and ends with a
read of the counters once the slice is quiet again. The memory latency is 200
cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - top_perf_spec_replay, top_perf_spec_replay_small
     - Eight ReadShared misses sent one at a time with speculation on, so the
       read register is free at each admission, must give PERF6 8, PERF7 0 and
       eight AR handshakes. Four ReadShared and four ReadUnique of lines that
       other agents hold in M are forwarded by the owners (SnpSharedFwd and
       SnpUniqueFwd), and must give PERF6 8 and PERF7 8, because the data is
       found on chip while each memory read is still pending. The AR handshakes
       of these reads are printed but not checked, because the notes leave the
       order of the AR and the cancel free. With speculation off, every way of
       one set is held by a ReadUnique whose owner answers late (600 cycles for
       the first way, 2,500 for the others), and a ReadShared miss in that set
       must still be waiting when the first owner answers. It replays again
       and again while the set stays busy, at most once per 8-cycle timer tick
       since no back-invalidation is released meanwhile, so PERF13 must lie
       between 2 and the wait in cycles divided by 8, plus 2. It then takes the
       freed way as its victim (PERF6 0, PERF7 0, PERF10 1, one SnpCleanInvalid
       and one AR). Four misses after speculation is turned on again must give
       PERF6 4. Six far atomics sent one at a time, three of them on lines that
       another agent holds, must then give PERF14 6. PERF13 must read 0 in
       every other phase, PERF5 must equal the forwarding snoops and PERF8 the
       AR handshakes that the testbench counts.
       Every count is read before the test ends. The test found PERF6, PERF7
       and PERF13 counted twice and PERF10 and PERF14 never counted, which are
       fixed.

Configuration, errors and credits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - top_way_disable
     - Disables way 5 under traffic with Upgrades in flight and contended
       lines in every way. A second commit is rejected as busy, and WAY_DRAINED,
       WAY_STATE and ``way_drained_o`` follow.
   * - top_way_enable
     - Drains way 3, drops its power-good and fills it with noise. No error
       beside it, the enable waits in WAY_PENDING while power-good is low, no
       error after it, and the way allocates.
   * - top_agent_offline, top_agent_offline_small
     - Agent 5 goes offline holding a dirty line, a share of a line with eight
       sharers and an armed monitor, with a read in flight. Its EvictDirty
       during the operation is taken and its ReadShared refused. It ends with
       nothing, is never snooped afterwards, and its old monitor fails after it
       comes back.
   * - top_cfg_retune
     - Eight commits of migratory mode, threshold and class reservations under
       mixed traffic, then three invalid commits rejected with their causes.
   * - top_offline_retried_evict
     - An EvictDirty retried in a class left six entries, then the agent is
       taken offline. The resend must be accepted while the operation runs and
       refused with err after it, and the class must take six requests again
       once the agent is back online.
   * - top_retry_grant
     - Reservations leave six entries to class 0, so requests are retried and
       resent on credit grants. Fails if nothing was retried.
   * - top_offline_grant
     - Class 0 gets six entries, filled by ReadOnce misses that hold no SF
       way. Five retried agents (three reads, two evictions), four of them
       holding grants, go offline. Resent evictions are served, resent reads
       refused, and a grant kept unused is reclaimed within NumAgents +
       TrkEntries + 2 cycles of the completion. An agent retried while the
       class stays full gets its grant at completion and is refused
       (ERR_REQ_OFFLINE). Then six class-0 requests are admitted at once and
       a seventh is retried and granted.
   * - top_sweep_hold, top_sweep_hold_small
     - The contended line is allocated while way 5 is the only allocatable
       way, so it sits there. Eight agents take it in turn (ReadShared,
       Upgrade, store) while way 5 is disabled. The commit must finish within
       6,000 cycles, and every handoff completes. The set has free ways, so the
       entry must move out of way 5 (PERF16 1, PERF17 0) and the line is found
       in another way.
   * - top_sweep_hold_end
     - Four way drains and two offline sweeps (the second of a sharer of the
       contended lines that answers snoops late), with contended lines in the
       drained way of the last two sets of the walk, in another way of those
       sets and of two sets in the middle, random traffic in the last 64 sets,
       and in the fourth drain 48 more lines whose holders answer late, so
       back-invalidation entries run short. Nothing may hang. The lines of
       the other way are read after the steering into the drained way, because
       a second steering would drain that way into its own.
   * - top_sweep_hold_release
     - Ten way drains with two contended lines in the drained way and nothing
       else in it, each line taken in turn by eight agents that answer snoops
       0 to 154 cycles late, at sweep shares 1 to 15. In rounds 0 to 5 the
       lines sit in the last set of each pipe, so that the sweep ends beside
       the busy way. In rounds 6 to 9 they sit in the middle of the walk, and
       two more contended lines in another way of the last sets keep the sweep
       going after it has left them. Each round must drain within 6,000
       cycles and move every valid entry of the way, counted through the
       backdoor at the commit (PERF16, at least the two lines, and PERF17 0).
       Afterwards no contended line may sit in two live ways or in the drained
       way, every request must complete, and the memory image must be correct.
       Two offline sweeps follow of a sharer of two contended lines that
       answers snoops 120 cycles late, in the last sets and in the middle, so
       the contended transactions have already removed it from the entries
       when the sweep finds their ways busy. Large build only.
   * - top_sweep_flag_drop
     - A line that one agent holds E (UX entry) is read by ReadOnce from a
       second agent while the owner's EvictClean sits in its buffer, so the
       owner answers the snoop I, 300 cycles late in round 0 and 6,000 in
       round 1. The line's way is disabled once the snoop has reached the
       owner. The completion pass writes the entry I and the read then waits
       on memory (latency 2,000 and 9,000 cycles), so the sweep passes the set
       again while the ReadOnce still holds the way. The line sits in set 0,
       the first of the walk, and then in the last set of pipe 1. The snoop
       must meet the eviction buffer, both agents must end in I, the line
       must be in no way, the drain must finish and the memory image must be
       correct. Large build only.
   * - top_offline_tag_lost
     - An offline operation before any tag loss reports nothing. A tag lost
       while the offline operation of two agents runs sets
       STATUS.OFFLINE_TAG_LOST, gives two fatal OFFLINE_TAG_LOST events (the
       lower id logged, the other in the overflow count) and raises the
       interrupt. After the loss an online commit is accepted, and an offline
       commit is rejected with STATUS.REJECT_TAG_LOST and changes nothing. The
       test does not check that the agents of the operation stay snoopable.
   * - top_offline_reject_tag_lost, top_offline_reject_tag_lost_small
     - The rejection of top_offline_tag_lost, with the lost line held dirty by
       the agent itself. Agent 5 holds two dirty lines, and the tag of one is
       lost (two tag bits, found by another agent's miss in its set). Its
       offline commit must be rejected with REJECTED and REJECT_TAG_LOST and
       no REJECT_CAUSE bit, the COMMIT_REJECTED interrupt and no error event,
       and ACT_AGENT_ONLINE0 keeps the agent. With a threshold of 0 as well,
       the rejection must carry both REJECT_CAUSE[11] and REJECT_TAG_LOST.
       After an accepted commit with every agent online, the agent's next
       ReadShared is served, its other dirty line is forwarded to a reader
       (SnpSharedFwd), and a read of the lost line broadcasts and gets the
       agent's dirty data.
   * - top_offline_tag_lost_in_flight, top_offline_tag_lost_in_flight_small
     - What an agent sees after an offline operation that met a tag loss,
       which top_offline_tag_lost does not check. Agent 6 holds three dirty
       lines, two of them in set 2045, which the sweep of pipe 1 reaches late
       in its walk. Right after the offline commit both tags there are lost,
       and another agent's miss in the set finds the errors while the
       operation is still busy and the agent still holds both lines. The
       operation must complete with DONE and
       OFFLINE_TAG_LOST, a fatal OFFLINE_TAG_LOST event with the agent's id
       and no further event, and the ERROR interrupt. The sweep must have
       taken the third line, and the agent keeps the two lost ones. Its
       ReadShared is then refused (ERR_REQ_OFFLINE), another agent's read of
       one lost line must broadcast to it and get its dirty data, and its
       EvictDirty of the other is accepted and written, which a later read
       shows. A commit that brings it online is accepted with the set still
       tag-lost, and its next ReadShared is served. On the RTL before this
       rule, both tests failed (the commit was accepted, and the broadcast
       missed the offline agent, so the reader got stale data).
   * - top_ecc_correctable
     - Single-bit errors in tag and body bits, ERR_LOCATION, ECC_CORRECTED and
       PERF15 counts, and no interrupt. With one error in every way of a set,
       the first lookup must count every way and write every other way back
       corrected, and the later lookups count nothing more.
   * - top_ecc_uncorrectable, top_ecc_uncorrectable_small
     - Double-bit body errors on idle and busy entries (broadcast, data kept)
       and double-bit tag errors (tag-lost set, an EvictDirty that misses, an
       Upgrade from a dirty owner), FATAL and the interrupt.
   * - top_ecc_busy_retire
     - Five request types each hold an entry while its owner answers late, and
       a read of another line of the set finds two flipped body bits in it.
       The requester is served once, the broadcast invalidates the line, and
       the chained reader gets E from the home.
   * - top_evict_tag_lost_late
     - A dirty line loses its tag, then a WriteUniqueFull and the owner's
       EvictDirty follow 0 to 19 cycles apart. An eviction answered after the
       broadcast sends clear byte enables, and memory keeps the written line.
   * - top_tag_lost_follow
     - Two dirty lines of a set lose their tags, a ReadShared of a third line
       finds both errors, and a ReadShared, a ReadUnique or the holder's
       EvictDirty of one lost line reaches the REQ port 1 to 5 cycles behind it.
       The follower must broadcast SnpCleanInvalid and get the dirty data, or
       the eviction must be taken with its data. One error is logged with one
       more counted, and a later read of the other lost line must still
       broadcast and collect its dirty data. A probe bound to the result port
       of ``fb_sf_pipe`` for one run at seed 1, not part of the testbench,
       showed the follower's result 1, 2, 3, 4 and 6 cycles behind the marking
       one. At spacing 5 the follower's P0 waits for the P5 write of its bank.
   * - top_axi_errors
     - Read and write SLVERR, ERR_LINE0 and ERR_LINE1, the interrupt, log
       overflow, and an atomic over a read error.
   * - top_credit_overrun
     - REQ, RSP and DAT flits sent with no credit during SF initialization are
       dropped and logged as ERR_CREDIT_OVERRUN with an overflow count of 2.
   * - top_link_regs, top_link_regs_small
     - Register behaviour of the link and map registers of register map
       version 3, with no request sent. ID reads 0x46420003, and CFG_LINK,
       ACT_LINK, LINK_STATUS and the 16 map registers read their reset values.
       CFG_LINK keeps its id and reserve fields and drops ENABLE, and ACT_LINK
       follows only at the commit. The map registers read the written value
       (bits [27:0], and [31] of the size) before and after the commit.
       Writes to ACT_LINK and LINK_STATUS answer PSLVERR and change nothing,
       and every access to 0x0B0, 0x0CC, 0x0FC, 0x158 and 0x178 (PERF22 and
       PERF30), 0x17C, 0x1FC, 0x202, 0x206 and 0x240 answers PSLVERR, the
       misaligned writes leaving range 0 as it was. Byte strobes are not
       exercised, because the APB driver always writes whole words.
   * - top_err_log_overrun_line
     - A REQ flit sent alone with no credit during SF initialization is logged
       as ERR_CREDIT_OVERRUN with its agent, the flit's line in ERR_LINE0 and
       ERR_LINE1 and no overflow, and the same request later gets E.
   * - top_err_two_snoop
     - Pairs of events 0 to 2 cycles apart either way: an RSP and a DAT
       overrun during SF initialization, then an unexpected RSP_SNP_RESP and a
       lone unexpected DAT_SNP_RESP_DATA flit. Each pair leaves one event
       logged with its agent and one in the overflow count.
   * - top_err_two_mem, top_err_two_mem_small
     - An RRESP error and a BRESP error released together, the B response from
       one cycle before the first R beat to two cycles after it. One event is
       logged with its line and one counted, the read data carries err, and
       the interrupt is raised.
   * - top_err_dat_repeat
     - WriteUnique, EvictDirty, atomic and snoop data, each with a copy of
       flit 0 carrying inverted data sent between its two flits. Each copy is
       dropped with one ERR_UNEXPECTED_MSG event for its sender and the
       interrupt, and a later read and the memory image show the real data.
   * - top_err_dat_after
     - The same for WriteUnique, EvictDirty and atomic data, with the copy of
       one flit sent right after both flits.
   * - top_reset_midtraffic
     - Reset in mid-traffic, described below.
   * - top_reset_backinv, top_reset_backinv_small
     - Reset while a back-invalidation waits for its snoop answer, described
       below.

Way drain moves
~~~~~~~~~~~~~~~

These tests place their lines in empty sets, where a miss takes the lowest
invalid way, and read the SF macros through the testbench backdoor to see
where each entry sits before and after the drain. The reference model checks
every response and line value, and each test ends with the memory image check.
Each test also runs in the Small build (``_small``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - top_drain_move_busy_race
     - A dirty line in way 0 of set 16 is read by a ReadUnique (14 rounds)
       and by a ReadShared with a forward (14 rounds), the request sent 4 to
       17 cycles after the way 0 disable commit. Witness lines in sets 14 and
       18 of the same way show when the sweep passed, and the rounds must
       include the sweep writing set 16 one, two, three and four cycles after
       the lookup, and the move coming before the lookup. The holder gets only
       its forwarding snoop, the line leaves way 0, PERF16 and PERF17 count
       every entry once, and a full set afterwards (victims) keeps one copy
       of each line.
   * - top_drain_move_offline
     - One commit disables way 0 and takes agent 5 offline while it is the
       only holder (clean and dirty), a sharer and the owner of lines in way 0
       of sets with free ways. It gets one SnpCleanInvalid per line and ends
       with nothing, the other holders keep their lines and are not snooped,
       every entry is counted as moved, the agent is never snooped
       afterwards, and its reads after it comes back online return the
       model's values.
   * - top_drain_move_ecc
     - Way 0 drains three times: over one corrected body bit and one corrected
       tag bit (the entries move with no snoop, ECC_CORRECTED 2, no interrupt,
       and the owner and sharer are snooped later), over two body bits
       (broadcast, the dirty data reaches memory, ERR_ECC_BODY_UNCORR, the
       interrupt, counted in neither PERF16 nor PERF17), and over two tag bits
       in the lowest free way of the set (the entry moves past that way, a
       fatal ERR_ECC_TAG_UNCORR, and a later miss in the set broadcasts).
   * - top_drain_move_counters
     - A drain of way 0 holding 24 lines alone in their sets (clean, dirty,
       two sharers, owned) moves every entry with no snoop and no change at
       the agents (PERF16 24, PERF17 0). Then 24 sets are filled with dirty
       lines, one agent for each way, and a way that holds entries only in
       those sets is drained with AXI W held for 3,000 cycles. At most 16
       back-invalidations may start while W is held, the commit must wait,
       and at the end PERF17 equals the entries of the way and each holder
       gets one SnpCleanInvalid per entry.

Cache stashing
~~~~~~~~~~~~~~

The stash tests use agent 1 as requester and agent 2 as target unless the
table says otherwise, and most make a fresh line for each case. Every case that
counts stashes reads PERF18 to PERF21 (offers, accepts, declines and drops)
once the slice is quiet and compares them, and the offers on SNP out, with the
counts of the reference model since the last mark. Each test with a
``_small`` line also runs in the Small build.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - top_stash_regs, top_stash_regs_small
     - Reset values of CFG_STASH_ENABLE0 and 1, ACT_STASH_ENABLE0 and 1 and
       PERF18 to PERF21, a shadow write that reaches the active copy only at
       the commit, PSLVERR on a write to the active copies (ACT_STASH_ENABLE1
       in the Large build only), the enable bit of an agent taken offline
       left set, and PERF21 counting one drop and clearing on a write.
   * - top_stash_write_full_states, top_stash_write_ptl_states,
       top_stash_once_shared_states, top_stash_once_unique_states, each also
       ``_small``
     - One stash kind on a miss, SC, SD, clean UX and dirty UX, for the write
       stashes also on SC with the target a sharer and on UX with the target
       the dirty owner, and in the Large build on a coarse entry that covers
       the target without naming it. Each case runs once accepted and once
       declined. It checks the snoops of the first pass (SnpUnique to every
       holder, or to every member of a coarse group, SnpShared to the owner
       only), exactly one offer with its opcode, the counts, the grant (M, E,
       or S on a hit of a StashOnceShared), the holders left, the memory
       writes (only dirty snoop data after an accepted write stash, one merged
       line after a declined one), no memory read by a WriteUniqueFull stash,
       and the grant of a later reader. Then an entry that turns SA while the
       stash waits behind a slow read (the stash misses after the broadcast
       and is offered), and a set that lost its tag before the stash (dropped).
   * - top_stash_drop_requester, top_stash_drop_requester_small
     - Each kind to its own requester, on a miss and over a dirty owner, is
       dropped with no offer. A write stash is served as the plain write (the
       owner is snooped and another agent's armed monitor is cleared), and a
       StashOnce sends no snoop, writes nothing and leaves that monitor armed.
   * - top_stash_drop_offline
     - Each kind to a target whose offline operation has completed is dropped
       and the target is never snooped. Once it is back online, a write stash
       to it is offered and accepted.
   * - top_stash_drop_going_offline
     - Each kind to a target whose offline operation is still running, held by
       the target's answer to the sweep's snoop 4,000 cycles late, is dropped.
   * - top_stash_drop_disabled, top_stash_drop_disabled_small
     - Each kind to a target whose stash enable bit is clear is dropped, a
       write stash to another agent beside it is offered, and once the bit is
       set again a StashOnceUnique to the target is offered.
   * - top_stash_drop_sa
     - Each kind over a dirty owner that answers its snoop 600 cycles late.
       Meanwhile a read of another line of the set finds two flipped body bits
       in the stash's way. The offer pass drops the stash, one
       ERR_ECC_BODY_UNCORR is logged, the broadcast follows the stash, and a
       later reader gets E from memory.
   * - top_stash_drop_tag_lost, top_stash_drop_tag_lost_small
     - Each kind in a set that lost a tag before the stash, and in a set whose
       tag the stash's own read finds lost, is dropped at the first pass. A
       write stash still broadcasts as the plain write, and a StashOnce sends
       no snoop. Then each kind whose way loses its tag while the first-pass
       snoop is out is dropped at the offer pass.
   * - top_stash_drop_named, top_stash_drop_named_small
     - StashOnceShared and StashOnceUnique whose entry names the target as a
       sharer, as the dirty UX owner, as the SD owner and as an SD sharer are
       dropped with no snoop and no memory write, and the target keeps its
       state.
   * - top_stash_malformed, top_stash_malformed_small
     - The stash flag on ReadShared, ReadUnique, ReadOnce, CleanInvalid and
       CleanShared, and a StashOnce without it, are refused with err and
       ERR_REQ_MALFORMED. In the Small build each kind to a target outside the
       build is refused too, also from an agent being taken offline. A plain
       write with the flag clear and a target of 63 is served with no offer.
   * - top_stash_once_shared_miss, top_stash_once_shared_miss_small
     - Two StashOnceShared misses and a StashOnceUnique miss grant E. The
       target stores silently, another agent's StoreExcl then fails, and a
       later reader gets the dirty data forwarded, or the target's EvictDirty
       is written to memory.
   * - top_stash_target_offline, top_stash_target_offline_small
     - A write stash whose target goes offline before its first pass, while
       the chain head is a ReadOnce on 8,000-cycle memory or a ReadUnique whose
       CompAck comes 3,000 cycles late, is dropped. One whose offer left before
       the commit is accepted late and granted M, the offline operation waits
       for it, and the sweep then takes the target's copy.
   * - top_stash_ptl_slow_read
     - Eight WriteUniquePtl stashes, on a miss and over a dirty owner, six
       accepted and two declined. On a miss the RSP_COMP_DBID and the offer
       come no earlier than the memory latency after the request. An accept
       is granted M, and memory gets one merged line after a decline and only
       the owner's dirty data after an accept.
   * - top_stash_ptl_read_error
     - A WriteUniquePtl stash whose old line comes with a read error is
       dropped and written with its strobes. Over a dirty owner the snoop data
       replaces the failed read and the stash is granted M. A StashOnceUnique
       over a read error is granted E with err set.
   * - top_stash_coarse_decline
     - A coarse entry covers agents 8 to 11, and agent 8 holds S. A
       StashOnceShared to agent 8 is offered and declined by the agent rules,
       and a later WriteUniqueFull or ReadUnique still snoops agents 8 to 11.
       Large build only.
   * - top_stash_way_disable, top_stash_way_disable_small
     - The way of a write stash whose target answers 2,000 cycles late is
       disabled. The drain waits for the stash, then moves the entry of an
       accepted stash (PERF16, one copy in the set) or finds the way of a
       declined one written I.
   * - top_stash_enable_change
     - A StashOnceShared waits behind a ReadOnce on 3,000-cycle memory while
       the target's enable bit changes, and keeps the bit of its admission.
       A StashOnceUnique admitted after the commit uses the new bit.
   * - top_stash_ecc_busy, top_stash_ecc_busy_small
     - A write stash and a StashOnceShared whose entry takes two body bit
       flips, and a write stash whose entry takes two tag bit flips, after the
       offer left and before the target's late accept. The accept is still
       granted and the write stash's memory write is still skipped. The
       broadcast after the stash collects the target's copy, M data included,
       or the tag-lost rules leave it with the target.
   * - top_stash_reset, top_stash_reset_small
     - Reset under random traffic with 30% stashes, with one offer unanswered
       (the target answers 3,000 cycles late) and one accepted grant waiting
       on 2,000-cycle memory. An ID read right after reset, ACT_STASH_ENABLE0
       at its reset value, a write stash served after reset, and random
       traffic again.
   * - top_stash_random, top_stash_random_s9, top_stash_random_small,
       top_stash_random_s10_small
     - Random traffic of every request type with 20% stashes (30% for
       ``_s9`` and ``_s10_small``, which run on 30 lines of one set). A stash
       step sends a WriteUniqueFull stash (40%), a WriteUniquePtl stash (20%),
       a StashOnceShared (20%) or a StashOnceUnique (20%) to any agent of the
       test, the requester included, and a target accepts at random where the
       agent rules let it (50%, 70% for ``_s9`` and 30% for ``_s10_small``).
       At the end PERF18 to PERF21 must equal the model's counts, PERF18 must
       equal PERF19 plus PERF20, and the run must have had an accept, a
       decline and a drop.
   * - top_stash_stream
     - One agent streams 400 write stashes and then 200 StashOnceShared
       misses over fresh lines to eight targets, 16 at a time, and each
       target reads its line 200 cycles after the write completed. Every
       stash must be offered and accepted. The test prints the stash rate, the
       share of first reads that hit and the mean occupancy from the REQ flit
       to the target's CompAck, and has no target.
   * - top_stash_close_victim_full, top_stash_close_victim_once_shared,
       top_stash_close_victim_once_unique and their ``_small`` lines
     - A full set in which the next ReadShared miss victimizes the stash's
       line (the only dirty UX entry, or the pseudo-LRU choice among SC
       entries). The stash follows the miss by 1 to 9 cycles, in some rounds
       behind a read of another set in the same bank. Each of 102 rounds must
       give exactly one offer, one grant in the state of the order in which
       the two were served (M, E after the victim, S for a StashOnceShared
       hit), one offer and one accept in PERF18 to PERF21 and the model, and a
       later reader that finds the expected entry. This is also the top-level
       form of the pipe model's stale stash pass (protocol notes, Model
       checking).
   * - top_stash_close_ptl_read_error, top_stash_close_ptl_stash_read_error,
       top_stash_close_once_read_error, top_stash_close_read_once_error,
       top_stash_close_atomic_read_error and their ``_small`` lines
     - Every read of the line answers SLVERR with the memory data inverted, so
       that any write built from a failed read shows in the final image. A
       WriteUniquePtl over a clean owner or on a miss, and a WriteUniquePtl
       stash dropped at either pass, must write with the byte enables as
       strobes. A StashOnce grants its usual state with err and writes
       nothing, and ReadOnce and CleanShared write nothing. An ATOMIC_ADD or
       ATOMIC_SWAP on a miss or over a clean owner (answering at once or 300
       cycles late) must carry err and leave the line unwritten, and over a
       dirty owner must write the new line computed on the snoop data, with
       err clear. The WriteUniquePtl and atomic tests failed on the RTL before
       the fixes.
   * - top_stash_mix_random, top_stash_mix_random_s12,
       top_stash_mix_random_small, top_stash_mix_random_s14_small
     - Random traffic of every request type with about 25% stashes of all four
       kinds (``_s12`` and ``_s14_small`` on 30 lines of one set), during
       which four stash enable commits, two agents taken offline and brought
       online again, two ways disabled and enabled again, three correctable
       and two uncorrectable body errors happen at random times, and an
       uncorrectable tag error last (after a tag loss no agent can be taken
       offline). Commits land while no REQ flit is in the slice, so that the
       model knows which requests came before them. PERF18 to PERF21 must
       equal the model's counts, and every offline operation must complete
       while the traffic runs (the test pauses the traffic after 10,000
       cycles so that a stuck operation ends the run, and then fails).

Offline sweep over an SA entry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

top_offline_sa_entry and its ``_small`` line take agent 5 offline while it
holds a dirty line whose entry was written SA, with valid check bits, through
the SF backdoor, so that nothing has broadcast it yet. Every agent, agent 5
included, must get SNP_CLEAN_INVALID for the line before STATUS shows done, the
dirty data must reach memory, and a later ReadShared must miss and get it.
Both lines failed on the RTL before the sweep took SA entries.

The mutant rows M57 and M60 are killed by two tests written for them.
sf_pipe_comp_answer (both builds) checks the data source that a completion
pass reports in all six request and answer cases, a value the tracker reads
only from the first pass, so the check is of the pipe's own output.
top_mig_unique_decay checks that a ReadUnique that ends a clean migratory grant
makes the counter decay, so that the next reader gets S, with one grant and one
decay counted.

WriteClean
~~~~~~~~~~

Snoops only take M or O away from a writer whose WriteClean is open, and the
agent models write such a line only in M. A writer that holds M or O when its
RSP_COMP arrives was therefore the owner when the home answered, and the model
fails the test on it. The model cannot tell a tag-lost set, so it lets
RSP_COMP_DBID find the writer in M, O, E or I, and fails it only in S, which
no owner pointer names. The entry itself is not modelled, so the directed
tests below check the entry that a WriteClean leaves by the snoops and grants
of the next request.

In the crossing cases another agent's REQ flit leaves for the slice first, and
the WriteClean is sent in the next cycle, so the other request's snoop always
meets the pending WriteClean. A watcher on AW and W pairs each burst with its
strobes. Every test has a ``_small`` line for the Small build.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - top_wclean_rows
     - UX with O = R, with a store while the WriteClean is open: RSP_COMP_DBID,
       no snoop, one AXI write, memory equal to the writer's E copy, and a
       later ReadShared forwarded by the writer. SD with O = R and two
       sharers: the writer keeps S, the next ReadShared is served from memory
       with no snoop, and a ReadUnique snoops the writer and all three sharers.
       The stale rows each get RSP_COMP and no write of their own: R named but
       not O (a CleanShared first turns the owner into a sharer), a miss (a
       CleanInvalid first), another owner (a ReadUnique first), and in the
       Large build a coarse cover (six sharers, one in the owner's group, and
       a CleanShared first).
   * - top_wclean_tag_lost
     - A miss in a tag-lost set, where the WriteClean's own lookup finds the
       two flipped tag bits, and where a read of another line marked the set
       before. Both get RSP_COMP_DBID and send no broadcast, the error is
       logged, and the next reader's broadcast finds the line in memory. A
       third case sends the WriteClean behind a CleanInvalid whose broadcast
       takes the line, so the data goes with every byte enable clear and only
       the broadcast's data is written.
   * - top_wclean_crossing
     - 18 rounds of another agent's request meeting the pending WriteClean of
       an M or O writer: ReadShared and ReadExcl (SnpSharedFwd), ReadUnique
       (SnpUniqueFwd and SnpUnique), Upgrade of the sharer, ReadOnce and
       CleanShared (SnpCleanShared), CleanInvalid, WriteUniqueFull,
       WriteUniquePtl, Atomic, StashOnceShared and StashOnceUnique to a third
       agent, and a write stash whose target is the writer, which must
       decline the offer. Each round checks RSP_COMP or RSP_COMP_DBID as the
       entry then stands, the byte enables of the writer's state at
       RSP_COMP_DBID (clear in E after SnpCleanShared), the writer's state
       afterwards and memory equal to any clean copy it keeps. Two more rounds
       cross a migratory grant (SnpUniqueFwdClean) with threshold 1. In eight
       last rounds the writer's UX line is the only UX entry of a full set, a
       ReadShared miss in the set takes it as its victim, and the WriteClean
       follows the miss by 0 to 7 cycles. The back-invalidation's
       SnpCleanInvalid must meet the pending WriteClean in at least one round,
       and the WriteClean then gets RSP_COMP (it did in all eight).
   * - top_wclean_overtake
     - RSP credits are withheld and used up, a ReadOnce leaves the O writer in
       S, its WriteClean is stale, and a ReadUnique follows it. The RSP_COMP
       must change nothing when it arrives, and the ReadUnique must get E. The
       test prints whether the ReadUnique's snoop reached the writer before
       the RSP_COMP, and does not fail when it did not.
   * - top_wclean_offline
     - A WriteClean of an agent being taken offline (its answer to the sweep's
       snoop of another line is 4,000 cycles late) is refused with
       ERR_REQ_OFFLINE while STATUS shows the operation busy, and the sweep then
       takes the line. After the operation, a WriteClean is refused with
       ERR_REQ_OFFLINE, and one with ``stash`` set with ERR_REQ_MALFORMED.
       Back online, a WriteClean is served.
   * - top_wclean_kept_tag_lost
     - A dirty line of the agent loses its tag while the agent is taken
       offline, so the agent stays in the snoop set. Its WriteClean of that
       line is refused with ERR_REQ_OFFLINE during the operation and after
       it, the agent keeps M, its EvictDirty is then served and the next
       reader gets the line from memory.
   * - top_wclean_malformed
     - A WriteClean with ``stash`` set is refused with ERR_REQ_MALFORMED, with
       no snoop and no write, and the writer keeps M. The same WriteClean with
       ``stash`` clear is then served.
   * - top_wclean_retry
     - Class 0 keeps six entries and six slow reads fill it. A WriteClean from
       M and one from O are retried, resent on their credit grants and served
       with RSP_COMP_DBID.
   * - top_wclean_partial
     - Four partly written lines (one to four stores, the last in O). The
       writer sends byte enables for the changed bytes only, and W must carry
       exactly those strobes, in one burst, with memory equal to the line.
   * - top_wclean_unexpected
     - The WriteClean's data carries one extra flit with inverted data, a
       repeat of flit 0 between the two flits or a copy of flit 0 or 1 after
       both. Each extra flit is dropped with ERR_UNEXPECTED_MSG for the writer,
       and memory holds the writer's clean copy.
   * - top_all_random_wclean, top_all_random_wclean_small
     - The traffic of top_all_random with 20% of the random steps sending
       WriteClean.

Every other random test runs with the default share of 3%. In ``make test
ONLY='^top_(rs|all)_random' JOBS=2`` the existing random lines sent 1 to 65
WriteCleans each, and in the run below top_all_random_wclean sent 71 (21
answered RSP_COMP_DBID, one of them with the byte enables clear) and its
``_small`` line 109 (88, three clear). The counts are printed in the STATS
lines of each random test.

In ``make test JOBS=2`` on commit ``57f6aa3``, with the RTL of the WriteClean
branch, 272 tests passed, none failed and the three listed stash targets
failed as known issues. That run had every line of the table except
top_wclean_unexpected and its ``_small`` line, which were added later and
passed in ``make test ONLY='^top_wclean_unexpected' JOBS=2``. On commit
``3b46fdd``, ``make test-verilator ONLY='^top_(wclean_|all_random_wclean)'
JOBS=2`` built both benches and passed all 22 lines of the table. In both rounds
of top_wclean_overtake the slice held the ReadUnique until the RSP credits
came back, so no snoop overtook the RSP_COMP.

Address map and remote lines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of this section run with the link disabled, so every request for a
line of an enabled range gets RSP_COMP with err set and is logged as
LINK_DISABLED. The reference model keeps the committed map and
refuses such requests in its checks. A test tells the model the shadow map
with each register write and marks the commit. From just before the COMMIT
write until four cycles after it, the model lets a request whose line the
commit moves see either map, and the same holds for a request taken earlier
and not answered yet. A retried request is judged again at its resend. A
refused EvictDirty loses its data, because the agent drops its buffer on the
error, so the model takes the memory value as the line's value from then on.
The error source (8) cannot be seen at the ports, except in the order of two
events logged in one cycle, and no test checks it.

Each test below also runs as a ``_small`` line in the Small build.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - top_map_regs
     - ID reads version 4. Reset values of CFG_LINK, ACT_LINK, LINK_STATUS
       (both ready flags set once the remote home model is ready) and the 16
       map registers, their write masks (the agent id fields are 4 bits wide
       in the Small build), byte strobes, PSLVERR on writes to ACT_LINK and
       LINK_STATUS, on the gaps beside the new registers and on a misaligned
       write, PERF22 to PERF30 readable and writable. Commits with the link
       disabled copy the fields to ACT_LINK and leave LINK_STATUS unlocked,
       also with GW_RESERVE 0, 1, 17 and 31, an enabled range of size 0, and
       class reservations of every tracker entry with GW_RESERVE 16. Every
       setting can be written back.
   * - top_map_edges
     - A range written and not committed acts on nothing. The first and last
       line inside a range of three units are refused, and the lines just
       before and after it are served. A range at base 0 and one on the top
       unit hold line 0 and the top line. A range that runs past the top holds
       the top units and nothing at address 0 (the sum of base and size is not
       cut to 28 bits). Overlapping ranges, and then one of them disabled. An
       enabled range of size 0 and a disabled range hold nothing, and a range
       disabled again frees its lines.
   * - top_map_opcodes
     - Every opcode on a remote line: the eleven that need no copy, both write
       stashes, Upgrade from S, StoreExcl after ReadExcl, WriteClean from M,
       EvictClean and EvictDirty. Each gets RSP_COMP with err, and the log
       holds LINK_DISABLED, not fatal, with the requester, the line in
       ERR_LINE0 and ERR_LINE1, the set in ERR_LOCATION and no overflow.
       IRQ_STATUS.ERROR and ``irq_o`` are set, no snoop, stash offer or AXI
       transfer of the line follows, PERF0, PERF1 and PERF18 to PERF21 stay 0,
       and the holders keep their states. ``irq_o`` follows IRQ_STATUS and
       IRQ_ENABLE. WriteClean is checked last.
   * - top_map_unchanged
     - A dirty owner, two sharers and an agent with an armed exclusive monitor
       hold lines of a unit that then turns remote. Eight request types of
       another agent are refused, each sent together with a request of a local
       line next to the unit or in the same SF set, which is served. No holder
       is snooped, memory is neither read nor written for the lines, the owner
       keeps its data, and the SF entries read back through the backdoor are
       unchanged. Once the unit is local again, a reader gets the owner's data
       forwarded, a ReadUnique invalidates the sharers, and the StoreExcl
       under the monitor succeeds.
   * - top_map_commit_timing
     - Eight commits, alternately making a unit remote and local, each with
       ten ReadShared requests sent one a cycle around it. A request whose REQ
       flit is taken after the completion cycle of the COMMIT write must see
       the new map, and the test prints which map each earlier one saw. In
       ``make test`` (seed 1, both builds) every request taken in the
       completion cycle saw the new map and every earlier one the old map
       (8 and 28 requests).
   * - top_map_order
     - On remote lines, malformed requests (a misaligned atomic, a StashOnce
       without the stash flag, the flag on a ReadShared) are logged as
       REQ_MALFORMED. While an agent's offline operation waits for its slow
       ReadShared, its ReadShared is logged as REQ_OFFLINE, its EvictClean as
       LINK_DISABLED and its misaligned atomic as REQ_MALFORMED. After the
       operation, a ReadUnique of a remote line is REQ_OFFLINE and a CleanShared
       with the stash flag REQ_MALFORMED.
   * - top_map_retry
     - Class 0 is left six entries, filled by slow ReadOnce misses. A
       ReadShared is retried, its line turns remote, and its resend on the
       credit grant is refused as LINK_DISABLED. A remote ReadShared sent
       while the class is full may be retried or refused at once, and must be
       refused in the end. Afterwards six class-0 requests are taken with no
       retry.
   * - top_map_random
     - Mixed traffic with 10% stashes over 32 lines in eight units and four
       sets. Two units (a quarter of the lines) are remote through
       overlapping ranges, beside an enabled range of size 0 and a disabled
       range. Halfway through, with REQ held, two other units take their
       place while agents may hold their lines. The model checks every
       request, and after the traffic and again after the flush the error log
       must hold LINK_DISABLED and count exactly the model's refusals (one
       logged plus the overflow count).
   * - top_map_random_retry
     - The same with every request in class 0, which is left six entries, at
       a higher rate, so that requests are retried and resent on credit
       grants. It fails unless some resends were refused as remote (87 in the
       Large build and 18 in the Small build under ``make test``, of 2,101 and
       2,056 retried requests).

Forwarding to a remote home
~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the link enabled the slice is tested in two benches. In ``tb_top`` the
link port is wired to a remote home model (``dv/tb/fb_remote_home.svh``). The
model follows the home rules of the protocol notes for the link agent id. It
keeps its own memory image for remote lines and a directory of the socket's
copy and of its own remote agents, checks every link message against that
directory and the line values, and makes remote agent traffic that reaches
the slice as link snoops (every snoop type, stash offers now and then). It has
knobs for answer latency, backpressure and credit delay on every link channel,
retries with credit grants, error answers and flagged data. The reference
model keeps the remote memory image apart, fails on any AXI access to a
remote line, and checks both memory images at the end.

The second bench (``dv/tb2``) holds two slices of the same build back to
back. Each is the home of four 1 MiB units, and its map makes the other's four
remote. The fabric of each slice sends every flit for its gateway agent to the
other slice's link port, and the other slice's LREQ, LRSP out and LDAT out
arrive as the gateway's flits. A line model of both sockets
(``dv/tb2/fb_two_model.c``) checks single writer or multiple readers across
both sockets, every data grant against the current value, atomics against the
value at their operand, StoreExcl after another agent's unique grant, and at
the end each slice's memory image against the final value of its lines. The
fabric between the slices has unbounded queues, so head-of-line blocking in a
real fabric is not modelled.

Each test below with a ``_small`` line also runs in the Small build.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Tests
     - What they check
   * - top_link_regs, top_map_regs
     - Register map version 4: the link enable committed and locked, writes
       to CFG_LINK and the map refused with PSLVERR while locked, REJECT_LINK,
       LINK_STATUS, PERF22 to PERF30.
   * - top_link_socket_i, _s, _u
     - Every request type on a remote line from socket I, S and unique, with
       the link request each needs, the local grant and the socket state
       after.
   * - top_link_answers, top_link_compack
     - Each link grant against each local request (the grant capped by the
       local row), the link CompAck after the local CompAck.
   * - top_link_retry, top_link_errors
     - A retried link request resent after the credit grant, an error answer
       and flagged data passed to the requester.
   * - top_link_victim, top_link_way_disable
     - The socket eviction of an SF victim and of a way drain.
   * - top_link_forward
     - WriteUniqueFull, WriteUniquePtl, atomics, CleanInvalid and CleanShared
       forwarded after the local part, and the stash drop of a remote line.
   * - top_link_latency
     - REQ flit to LREQ flit at the port for a remote miss, against the
       8-cycle latency target.
   * - top_link_random, _retry, _cache, _cache_retry
     - Random traffic with a quarter of the lines remote, remote snoops,
       backpressure on every link channel, retries.
   * - top_lsnp_cfg, top_lsnp_gateway_reserve, top_lsnp_counters
     - Link configuration, the gateway reserve and the link counters.
   * - top_lsnp_table_*
     - Every link snoop type against a miss, SC, SCU, SD and UX with clean
       and dirty holders: local snoops, the answer, the forward and the
       socket state after. The ``_bp`` lines add backpressure and link
       latency up to 200 cycles.
   * - top_lsnp_monitor
     - Monitors cleared when a link snoop leaves the socket I.
   * - top_lsnp_pass_upgrade, _pass_evict, _pass_wclean, _pass_victim
     - The passing rule: a link-first Upgrade, a socket eviction and a
       WriteClean whose only open item is on the link, a victim
       back-invalidation with its socket eviction open.
   * - top_lsnp_wait_local, top_lsnp_order, top_lsnp_local_line
     - A link snoop behind a transaction with local work open, two link
       snoops of one line in order, a link snoop for a local line.
   * - top_lsnp_offline, top_lsnp_ecc, top_lsnp_ecc_waiting
     - An agent taken offline holding remote lines, an uncorrectable body
       error on a remote entry with and without a transaction waiting on the
       link.
   * - two_random, two_random_s2, two_random_victims, two_mixed,
       two_mixed_s4, two_mixed_home_writes, two_local
     - Two slices: random and mixed traffic of both sockets with
       backpressure, victims on one set, local traffic only.
   * - two_link_fill
     - Both trackers filled with remote requests and snoops flooded to both
       gateways (FW-3).
   * - two_joint_reset, two_joint_reset_together
     - Both slices reset in mid-traffic, released 300 cycles apart and
       together, and a remote access from the first cycle after reset
       (FW-5).
   * - two_upgrade_pass
     - An Upgrade crossing the other socket's ReadUnique at every offset of a
       sweep (FW-1).
   * - two_monitor_evict
     - A StoreExcl after the socket evicted the line and the other socket
       wrote it (FW-4).

Evictions behind a waiting miss
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests check the first rule of Progress in the protocol notes (Forwarding
to a remote socket's home node): while the head of a line's chain has missed
outside a tag-lost set and replays for want of a way or a back-invalidation
entry, every EvictClean, EvictDirty and WriteClean behind it gets RSP_COMP at
once and frees its entry. Every test has a ``_small`` line.

A miss can only head a chain of stale evictions when the line has no entry and
the evictions are still on their way, so the tests keep the eviction flits back
in the fabric. In the contended line's set every other way holds a clean line
shared by two agents. Agent 2 takes the line in E and evicts it, and a
ReadUnique of agent 3 takes it from the eviction buffer. Agent 3 then stores,
evicts, and loses the line to a ReadUnique of agent 4 the same way. Agent 4
stores and sends WriteClean. A miss of a new line in the set must then take the
line, now the only UX entry, as its victim, and the victim's snoop takes the M
copy while the WriteClean is open. The line then has no entry, the set is full
and nobody holds the line, which the test checks through the SF backdoor, and
the EvictClean, EvictDirty and WriteClean have not reached the slice yet.

We count an answer as early when it comes within 200 cycles of its REQ flit
while the head still waits. The protocol notes ask for the answer at once and
give no figure, so the bound is the test's own, far below the 2,500 cycles
for which the held snoop answers keep the head waiting.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - top_chain_backinv_full
     - Sixteen victims whose owners answer 2,500 cycles late hold every
       back-invalidation entry (the Small build fills two sets of pipe 0).
       A ReadShared of the contended line then misses in its full set, and
       behind it come the EvictClean, a ReadShared, the EvictDirty, the
       WriteClean and a ReadUnique of the line, 40 cycles behind the head in
       round 0 and at once in round 1. Round 2 repeats round 0 with a
       ReadUnique head on a set of pipe 1. All three must get RSP_COMP without
       data (no RSP_COMP_DBID for the EvictDirty or the WriteClean) while the
       head and both later requests still wait, PERF13 must rise, the head
       must get E from the home, and the head, the ReadShared (forwarded S)
       and the ReadUnique must be granted in that order.
   * - top_chain_ways_busy
     - The same, with every way of the set held by a ReadUnique whose snoop
       answers come 2,500 cycles late instead of a full back-invalidation
       table.
   * - top_chain_entries_free
     - top_chain_backinv_full with class 0 left six tracker entries by the
       reservations of the other classes. The room is first measured in the
       quiet slice (six of seven long ReadOnce misses admitted). After the
       early answers, six long ReadOnce misses must see exactly three retries,
       because only the head and the two later requests still hold entries.
   * - top_chain_release_race
     - Four rounds of top_chain_backinv_full with six stale requests (the
       EvictClean, four EvictDirty and the WriteClean) and the two later
       requests sent three cycles apart, in a window that starts 15 cycles
       before the first held snoop answer is due, 3 cycles later in each
       round. A stale request sent before that answer, while no entry can
       free, must be answered early. Later ones may be answered early or
       after the head's grant, but always with RSP_COMP, and the rounds
       together must see both.
   * - top_chain_random
     - Random traffic of 3,000 operations on 40 lines of one set (24 in the
       Small build), WriteClean included, with a quarter of the agents
       answering snoops 100 to 400 cycles late. A monitor of the ports counts
       the evictions and WriteCleans answered RSP_COMP while an older
       admitted request of their line has not yet sent its CompAck, which the
       chain order allows only through the early answer. The count must not
       be 0.
   * - top_chain_waits
     - Negative cases. A ReadUnique that hits the owner's M copy waits 600
       cycles for the owner's answer, and the owner's EvictDirty crosses the
       snoop. A ReadShared that misses and takes a free way waits 1,500 cycles
       for memory, behind it the stale EvictClean of a copy that a CleanInvalid
       took from the eviction buffer. Neither head may replay, and each
       eviction must stay open until its head is served and then get RSP_COMP.
       Last, SNP credits are withheld while a miss takes the owner's M line as
       its victim, a ReadShared of that line replays for the line's own
       back-invalidation, and the owner's EvictDirty follows. For 300 cycles,
       while the victim snoop waits at the port and the dirty line sits
       unsnooped in the eviction buffer, neither may be answered.
   * - top_chain_tag_lost
     - Negative cases in a tag-lost set. A ReadOnce of the lost line
       broadcasts, the owner answers 600 cycles late, and the owner's
       EvictDirty crosses the broadcast. It must wait for the ReadOnce and get
       RSP_COMP_DBID, with clear byte enables. Then the set is refilled, every
       back-invalidation entry is held, and a ReadShared of a lost line misses
       and replays (PERF13 rises). The owner's EvictDirty behind it must stay
       open until the ReadShared is served.

We ran ``make test ONLY='^top_chain_' JOBS=2`` on the RTL with WriteClean and
the early answers, and all fourteen lines passed. Each of the 54 stale requests of
top_chain_backinv_full, top_chain_ways_busy and top_chain_entries_free (both
builds, three rounds each) got RSP_COMP 6 to 8 cycles after its REQ flit. The
heads were served 2,361 to 2,445 cycles after their flits, and PERF13 rose by
147 to 152. Every round of top_chain_entries_free saw three of six long reads
retried. In the negative cases the eviction behind the hit was answered 625
cycles after the head's grant, the one behind the miss that took its way 16
cycles after it, and the EvictDirty behind the broadcast 638 cycles after its
flit. With the victim snoop held, the EvictDirty was answered 16 cycles after
the head, 544 cycles (Small) and 545 cycles (Large) after its flit. In
top_chain_release_race, of the 48 stale requests of both builds, every one sent
up to the cycle of the first held answer was answered early, those sent 3 to 9
cycles after it went either way, and those sent 12 or more cycles after it
were answered after the head's grant (38 early, 10 after). top_chain_random
counted 9 answers ahead of an older request (14 in the Small build). A whole
``make test JOBS=2`` on the same tree, with the reference model change under
Stash offers, passed 291 tests, with the three stash target tests failing as
listed in the known issues. The EvictDirty behind the replaying
ReadShared in the tag-lost set was answered after the ReadShared, about 4,900
cycles after its flit.

On the RTL before the early answers, top_chain_waits and top_chain_tag_lost
passed, and top_chain_backinv_full, top_chain_ways_busy and
top_chain_entries_free failed at their first early answer in both builds. The
tests written later were run on that RTL from a copy of the tree outside the
repository. top_chain_waits, its last case included, passed,
top_chain_release_race failed at its first early answer, and top_chain_random
counted no answer ahead of an older request and failed, in both builds. In a
probe run of the first six failing lines with the early-answer and entry checks
turned into messages (a local edit, not kept), everything else passed. The
stale requests got RSP_COMP 2,342 to 2,509 cycles after their flits, only once
the held snoop answers had let the head go on, and in top_chain_entries_free
all six long reads were retried while the three stale requests still held their
entries.

Completion order, migratory grantees and shared entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These directed tests check rules of the protocol, interface and register notes at
the ports. Every test has a ``_small`` line, and each of them failed on the RTL
before the rule it checks was met in the design, except top_status_lower_at_once,
which checks a rule that the design met before.

A commit that raises a class reservation, or enables the link while one is set,
is checked as a raise by the commit helpers of every test. Until the raise is in
force every STATUS read shows BUSY and RESERVE_PENDING with IDLE and DONE clear,
and IRQ_STATUS.COMMIT_DONE stays clear. Under traffic the raise must be in force
within 300 cycles plus the memory latency after every agent transaction open at
the commit has closed. A commit that only lowers reservations shows DONE at the
first read.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Rule and check
   * - top_rule_clean_shared_order, top_rule_clean_invalid_order
     - A CleanShared or CleanInvalid whose snoop collects dirty data gets RSP_COMP
       only after both W beats of the write of that data are accepted. WREADY is
       held low for 300 cycles, and memory must hold the owner's data.
   * - top_rule_mig_fwd_m, top_rule_mig_kept_o
     - A migratory grantee that forwards M or keeps O is dirty, so the counter does
       not decay (PERF12 unchanged) and the next ReadShared still gets the
       migratory grant.
   * - top_rule_snp_fwd_fields
     - Every snoop opcode but the three forwarding ones goes out with
       ``fwd_agent`` and ``fwd_txn_id`` zero. The port checks hold the same rule
       for every SNP flit of every test.
   * - top_rule_stash_remote_full, top_rule_stash_remote_ptl
     - A write stash of a remote line is dropped and forwarded as the plain write,
       with no offer to its target and no assertion fired.
   * - top_share_reserve_raise
     - Class 0 is raised to 30 percent of the tracker and cleared again every 300
       cycles while every entry is held. Every request completes and no ingress
       assertion fires.
   * - top_share_gateway_raise, top_share_gateway_raise_own
     - With the link enabled and every entry open to requests held, a raise of
       class 0 gives other agents' writes RSP_RETRY_ACK and never a gateway entry,
       and the gateway's EvictClean is answered within 300 cycles. The raise
       stays BUSY with RESERVE_PENDING while the writes hold their data, a second
       commit is rejected as busy with ACT_RESERVE unchanged, and STATUS shows
       DONE once the data is released.
   * - top_share_raise_gateway_busy, top_share_enable_gateway_busy
     - The gateway keeps every entry open to it busy with class-3 writes, sends
       the data of its oldest write every 12 cycles and a new write whenever
       fewer than 16 wait. After a class-0 raise of 8, or after the link enable
       with class 0 reserved before it, eight class-0 writes of other agents get
       RSP_CREDIT_GRANT and RSP_COMP_DBID within 300 cycles of the close of the
       last write admitted before the commit, and the gateway still gets entries.
       The raise, or the link enable, stays BUSY with RESERVE_PENDING and rejects
       a further commit as busy until entries free, and shows DONE within 20
       cycles once the eight class-0 writes are admitted.
   * - top_reserve_raise_gateway_reserve, top_reserve_raise_gateway_first
     - Other agents' writes hold every entry open to them and class 0 is raised.
       The gateway, holding nothing, gets three writes and an EvictClean within
       300 cycles, and a fourth write is retried. While the fillers close and the
       gateway keeps sending, the class-0 writes are admitted within 300 cycles
       of the last filler closing, and within 100 cycles of the eighth. The
       raise waits with BUSY and RESERVE_PENDING and rejects a further commit as
       busy while every entry is held, and shows DONE within 20 cycles once the
       class-0 writes are admitted.
   * - top_reserve_raise_gateway_evicts
     - The gateway holds its entries with writes and sends a WriteClean or
       EvictClean every 16 cycles while a class-0 raise waits. Class 0 is admitted
       within 300 cycles of the last earlier write closing, and every write-back
       is answered within 300 cycles.
   * - top_reserve_enable_idle, top_reserve_enable_busy
     - Reservations committed before the link enable are back in force within 40
       cycles of the enable on an idle tracker, and within 300 cycles of the last
       earlier write closing on a full one. ACT_RESERVE reads back as committed.
       On the idle tracker the enable and the later split show DONE within 40
       cycles of the commit. On the full one the enable stays BUSY with
       RESERVE_PENDING until the class-0 writes are admitted.
   * - top_reserve_raise_two_classes
     - Classes 0 and 2 raised together while everything is held and class-3
       writes stream in are served in class order, class 0 first.
   * - top_admit_gateway_class
     - Class 0 reserves 8 entries, the link is enabled with GW_RESERVE 4, and
       class-3 writes with held data take every shared entry. The gateway's six
       class-0 writes fill its reserve and three are retried. Nine class-0 writes
       of agents 0 to 7 must then get eight entries within 100 cycles of the last
       RSP_RETRY_ACK, and the ninth is retried.
   * - top_admit_gateway_class_both
     - The same, after which the gateway's held data leaves one write every 40
       cycles. In every cycle class 0 keeps its eight entries, the ninth write
       stays out and the gateway has no more entries than it freed, and every
       transaction closes.
   * - top_status_raise_waits
     - Every tracker entry is held by class-3 writes and class 0 is raised to 8.
       STATUS reads BUSY and RESERVE_PENDING with IDLE and DONE clear, and a
       second commit is rejected as busy with ACT_RESERVE unchanged and
       IRQ_STATUS.COMMIT_DONE clear, until eight held writes have sent their
       data. One write is released every 12 cycles, and STATUS must show IDLE,
       DONE and COMMIT_DONE within 50 cycles of the eighth write's last data flit.
   * - top_status_lower_at_once
     - With the tracker full, a commit that lowers class 0 from 8 to 2 reads IDLE
       and DONE at the first STATUS read, and a further commit is accepted.
   * - top_status_link_enable
     - Class 0 is set to 8 on an idle tracker and the tracker is then filled. The
       commit that enables the link stays BUSY with RESERVE_PENDING and rejects a
       second commit until eight held writes have sent their data, and then
       shows IDLE and DONE within 50 cycles.
   * - top_reserve_raise_random
     - Random traffic of every agent and the gateway, with held write data, the
       link enabled under traffic and random raises and lowers. End checks pass
       and every retried request is granted within 2,000 cycles.
   * - top_commit_reserve_random, top_commit_reserve_random_link
     - Raised, lowered, mixed and oversized class reservations are committed
       while every agent runs mixed traffic with held write data. In the
       ``_link`` lines the gateway also runs out of room while the classes still
       have room. From the transactions that may and that surely hold entries,
       counted per class at the ports, a commit or STATUS read while a raise
       cannot be backed must show busy (BUSY and RESERVE_PENDING, or a rejection
       with REJECT_CAUSE busy). A raise completes within 20 cycles of the
       transactions open at its commit freeing, and a request of a backed class
       from another agent than the gateway is never retried while its class
       holds fewer entries than it reserves. Seeds 1 to 6 were run by hand.
   * - top_share_pipe1_miss, top_share_pipe1_offline
     - While misses of even sets keep the back-invalidation entries busy, a miss
       of an odd set is served within four times the mean pipe-0 miss latency
       plus 1,000 cycles (at most 5,000), and an agent that holds lines of odd
       sets goes offline within 15,000 cycles.
   * - top_share_pipe0_miss, top_share_pipe0_offline
     - The same with the pipes swapped.
   * - top_perf_latency_spec_off
     - With speculation off, a miss sends no speculative read, and the test
       reports the cycles from its REQ flit to its AR.

Directed cases from the protocol model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each ``top_case_*`` test replays one counterexample of the protocol models
(protocol notes, Model checking) on the slice.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - What it checks
   * - top_case_clean_invalid_requester
     - CleanInvalid from the dirty owner writes its data back.
   * - top_case_offline_install
     - A ReadUnique of the agent admitted before its offline commit installs
       the line, and the sweep still removes it.
   * - top_case_offline_evict
     - An EvictDirty sent after the offline commit is taken, and a ReadShared
       is refused.
   * - top_case_offline_victim_snoop
     - With snoops blocked, the offline operation stays busy while a victim
       snoop of the agent waits.
   * - top_case_offline_cleaninvalid_snoop
     - The same while another agent's CleanInvalid snoop of the agent waits.
   * - top_case_pipe_bypass_distance4
     - Two misses on one set 3 to 5 cycles apart never take the same way.
   * - top_case_upgrade_after_invalidation
     - An Upgrade whose copy a racing ReadUnique invalidated gets data.

The three stash cases of the bite checks (``model_stash_offer_early``,
``model_stash_offline_target`` and ``model_stash_shared_e_as_sharer`` in
``dv/tests/cases``) have no top-level test yet.

Target tests
------------

Each target test prints its figure as a ``FIGURE`` line and fails when the
figure misses the target. The figures below are from the run of ``make test``
that ``bash .ci/run`` made on a clean clone of the release sources (commit
``a9ff6d6``, whose RTL is that of the release), in which all 165 tests passed.

.. list-table::
   :header-rows: 1
   :widths: 18 30 24 28

   * - Test
     - Figure
     - Target
     - ``make test``, seed 1
   * - top_latency
     - ``latency_cycles`` (the larger of ``latency_ar_cycles`` and
       ``latency_snp_cycles``), from the REQ flit to AR valid for a miss and
       to the SNP flit for a forwarded read, 100-cycle memory
     - at most 8 cycles
     - 8 (AR 4, SNP 8)
   * - top_stream
     - ``stream_lines_per_cycle`` over 6,000 cycles, 64 agents, 120-cycle memory
     - at least 0.45
     - 0.490
   * - top_way_disable
     - ``way_disable_cycles`` and ``way_disable_throughput_pct``, 200-cycle
       memory
     - within 6,000 cycles at 70% or more of the undisturbed rate
     - 1,860 cycles, 102.2%
   * - top_way_drain_load
     - ``way_drain_cycles`` (commit to STATUS done) and
       ``way_drain_throughput_pct``, with the way holding entries in
       ``way_drain_sets`` sets, saturating load, 80 to 200-cycle memory
     - within 6,000 cycles at 70% or more of the undisturbed rate
     - 2,456 cycles, 80.1%, 1,279 sets
   * - top_way_drain_full
     - ``way_drain_full_cycles`` and ``way_drain_full_throughput_pct``, with
       the SF half full, ``way_drain_full_entries`` entries in the way, and
       ``way_drain_full_moved`` and ``way_drain_full_backinv`` (PERF16 and
       PERF17), saturating load, 80 to 200-cycle memory
     - within 6,000 cycles at 70% or more of the undisturbed rate, PERF16 and
       PERF17 as the occupancy decides
     - 3,808 cycles, 76.5%, 1,280 entries, 764 moved, 516 back-invalidated
   * - top_mig_lock_handoff
     - ``mig_handoff_cut_pct``, 8 agents, 64 handoffs
     - at least 30% fewer messages per handoff
     - 50.0
   * - top_mig_read_mostly
     - ``mig_read_mostly_added_pct``, 800 steps
     - at most 2% more messages
     - -0.04

top_mig_lock_handoff_small prints the same figure (50.0 in this run). top_stream
checks its target in the Large build only, because the target is stated for
64 agents.

top_way_disable drains a way that holds a few dozen lines under light traffic,
which does not load the slice. top_way_drain_load measures the same target with
a full way and a saturated slice, and top_way_drain_full with the rest of the SF
half full as well, as described next.

The same targets are measured with stashes in the traffic by the
``top_stash_mix_*`` tests, beside the tests above, which stay as they are.
About 10% of requests are stashes of all four kinds, and the undisturbed rate of
the way-drain test is measured with the same mix. A line moved counts a read
grant or a stash grant. The figures are from ``make test`` on the sources of
the README's Measured results, seed 1.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Test
     - Mix
     - Target
     - Figure
   * - top_stash_mix_latency, top_stash_mix_latency_small
     - six stash cases (misses and hits) beside the plain cases, one at a
       time, 100-cycle memory
     - at most 8 cycles
     - plain 8 (AR 4, SNP 8). Stashes AR 4, SNP 16: missed, known issue
   * - top_stash_mix_stream
     - 8.5% of REQ flits are stashes of fresh lines to another agent, which
       accepts
     - at least 0.45 lines per cycle
     - 0.441 (0.365 read grants): missed, known issue
   * - top_stash_mix_way_drain
     - 10% stashes in both windows, saturating load, 80 to 200-cycle memory
     - within 6,000 cycles at 70% or more
     - 2,632 cycles, 76.7%, 1,279 sets
   * - top_stash_mix_mig_lock_handoff and its Small line
     - 11% stashes with the detector off, 20% with it on
     - at least 30% fewer messages per handoff
     - 41.0 (9.72 to 5.73 messages per handoff)
   * - top_stash_mix_mig_read_mostly
     - 10.7% stashes
     - at most 2% more messages
     - 0.00. The detector made no migratory grant in this workload, so the
       figure shows that it adds nothing, not a saving.

The stash latency is that of a WriteUniqueFull stash that misses, whose first
SNP is its offer. The offer leaves from the offer pass (protocol notes, Cache
stashing), one more trip through the tracker's issue port and the pipe than
the first pass. Every other stash case issues its AR or first SNP within 8
cycles.

Way drain under load
~~~~~~~~~~~~~~~~~~~~

top_way_drain_load runs in the Large build with 80 to 200 cycles of memory
latency. Before the drain we fill way 9 by the allocation rule. Only way 9 is
enabled while the lines are placed, so it is the only allocatable way and every
line that misses goes there. One line is placed in each set whose number
modulo 8 is below 5 (1,280 sets), and then every way is enabled again.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Entry in way 9
     - Share
     - How it is made
   * - UX, clean
     - 50%
     - ReadShared on a miss.
   * - UX, dirty
     - 20%
     - ReadUnique and a store.
   * - SC, two sharers
     - 10%
     - Two ReadShared.
   * - SD
     - 10%
     - ReadUnique and a store, then a ReadShared of another agent.
   * - SC, three sharers
     - 7.5%
     - Three ReadShared.
   * - Coarse vector
     - 2.5%
     - Six ReadShared from agents in six different groups.

Just before the commit, the test also puts these in place:

* double-bit body errors on four idle UX entries,
* four dirty UX entries made SA, each by a double-bit body error while a
  ReadShared of another agent waits 400 cycles for the owner's snoop answer,
  and a lookup of a second line of the set finds the error (the test reads the
  entry state through the SF backdoor and fails unless all four are SA),
* 32 Upgrades (16 from SC sharers, 16 from SD owners) and 48 reads (ReadShared
  of 32 clean UX lines and ReadUnique of 16 dirty ones) in flight.

The test counts the sets of way 9 that hold an entry as the placed lines that
some agent still holds in the reference model at the commit
(``way_drain_sets``), and it fails below 1,024.

The load is random traffic from all 64 agents on 512 pool lines, which sit in
the populated sets so that they allocate only the other ways. Every agent keeps
two requests outstanding and tops up after every cycle, so that 128 requests
compete for the 96 tracker entries and an agent issues its next request in the
cycle after one completes. On a pool line it does not hold, an agent sends
ReadShared (60%) or ReadUnique (40%), or evicts one of its pool lines when it
already holds six. On an S or O line it sends an Upgrade or an eviction with
equal chance, and on an E or M line it stores (60%) or evicts.

The undisturbed rate is the grant rate (read and Upgrade grants per cycle) over
4,000 cycles after a 2,000-cycle warm-up, before the commit. The drain rate is
the grant rate from the commit to STATUS done, less the test's own 88 requests
issued before the commit. The whole run is checked by the reference model, and
the final memory image after all agents flush.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Per cycle, ``make test`` seed 1
     - Undisturbed window
     - Drain window
   * - Grants
     - 0.502
     - 0.459
   * - REQ flits taken
     - 0.873
     - 0.781
   * - RSP in flits
     - 0.763
     - 0.809
   * - RSP in flits waiting in the fabric (mean)
     - 2.0
     - 13.8
   * - SNP flits from back-invalidation slots
     - 0
     - 0.100
   * - Other SNP flits
     - 0.286
     - 0.274
   * - AXI W beats
     - 0.333
     - 0.290
   * - AXI AR
     - 0.426
     - 0.400

Every set of way 9 keeps 15 free ways, so the drain moves each entry and
snoops only for the entries with a body error, which leave as SA broadcasts.
Those are the 256 back-invalidation snoops of the drain window. RSP in stays
below one flit per cycle, and the drain takes about as long as the sweep walk
at the reset sweep share.

We also ran the test by hand on seeds 2 to 4, with the simulator command of
``make test``. These runs are not part of ``make test``. Two plusargs exist
only for such probes (``+drain_depth`` sets the requests each agent keeps
outstanding, ``+drain_sweep_share`` writes the sweep share before the
commit), and these runs use neither.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Seed
     - Drain
     - Throughput kept
   * - 1 (``make test``)
     - 2,560 cycles
     - 84.6%
   * - 2
     - 2,656 cycles
     - 85.9%
   * - 3
     - 2,568 cycles
     - 86.7%
   * - 4
     - 2,656 cycles
     - 86.1%

All four seeds pass. Way 9 held entries in 1,278 to 1,280 sets at the commit.

Way drain with a full filter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

top_way_drain_full runs the drain of top_way_drain_load with the SF about half
full, so that some sets of the drained way have no free way. Way 9 is filled
as in top_way_drain_load, with every entry kind in every set class. Then every
way is enabled and one clean line per holder is read into the other ways of
each set, 15,360 lines in all, by set number modulo 8.

.. list-table::
   :header-rows: 1
   :widths: 22 18 20 40

   * - Set modulo 8
     - Sets
     - Valid ways
     - At the drain
   * - 0, 1
     - 512
     - 16 (way 9 and 15 others)
     - No free way. Back-invalidated.
   * - 2, 3, 4
     - 768
     - 8 (way 9 and 7 others)
     - Moved to a free way.
   * - 5, 6, 7
     - 768
     - 3, and the pool lines
     - Nothing in way 9.

At the commit the SF holds 16,931 of 32,768 entries (51.7%), each agent about
265 lines. The load is the traffic of top_way_drain_load on 512 pool lines,
which here sit in the sets of the third class, so that the traffic never
allocates in a set that holds a way-9 entry and the occupancy of those sets is
known at the commit. The rates are measured the same way. Before the commit the
test puts in place double-bit body errors on four idle UX entries in full sets
and four in sets with free ways, and the same 32 Upgrades and 48 reads as
top_way_drain_load. The busy SA entries of top_way_drain_load are left out,
because their retirement races the sweep and would make the counts unknown.

Just before the commit the test reads every row of the SF through the
backdoor, checks that each set has the occupancy of its class, and counts the
valid entries of way 9 by class. It then checks:

* the drain within 6,000 cycles and at least 70% of the undisturbed rate,
* PERF16 + PERF17 equal to the valid entries of way 9 without the eight with a
  body error, which leave as SA broadcasts and are counted by neither,
* PERF16 equal to the entries in sets with a free way and PERF17 to those in
  full sets, each without its body errors,
* every untouched line of a set with a free way found outside way 9 with the
  holders it had, and every untouched line of a full set held by no agent,
* every line with a body error held by no agent and in no live way,
* every response and line value against the reference model, and the memory
  image after all agents flush.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Per cycle, ``make test`` seed 1
     - Undisturbed window
     - Drain window
   * - Grants
     - 0.501
     - 0.403
   * - REQ flits taken
     - 0.854
     - 0.678
   * - RSP in flits
     - 0.765
     - 0.973
   * - RSP in flits waiting in the fabric (mean)
     - 1.7
     - 47.8
   * - SNP flits from back-invalidation slots
     - 0
     - 0.394
   * - Other SNP flits
     - 0.291
     - 0.243
   * - AXI W beats
     - 0.315
     - 0.320
   * - AXI AR
     - 0.435
     - 0.351

The table above is from an earlier run at seed 1, before the pin registers. In
the release run the drain meets both targets at seed 1 (3,808 cycles, 76.5%),
and PERF16 reads 764 and PERF17 516, as the test expects, PERF17 counting the
entries with a body error as drain back-invalidations (review row MV-6). The
512 back-invalidations of full sets bring RSP in near one flit per cycle again,
as before the move.

We ran seeds 2 to 4 by hand in the same way, before the pin registers.

.. list-table::
   :header-rows: 1
   :widths: 16 20 20 22 22

   * - Seed
     - Drain
     - Throughput kept
     - PERF16
     - PERF17
   * - 1 (``make test``)
     - 3,756 cycles
     - 76.1%
     - 764
     - 516
   * - 2
     - 3,856 cycles
     - 77.9%
     - 764
     - 516
   * - 3
     - 3,800 cycles
     - 77.2%
     - 764
     - 516
   * - 4
     - 3,688 cycles
     - 79.3%
     - 765
     - 515

The drain met both targets on every seed in that run. A later run by hand on
seeds 2 to 4, still before the pin registers, passed with 764 entries moved
and 516 back-invalidated on each seed, and moved no entry with a body error.

Cover points
------------

The cover points of the plan are cover properties in ``fb_cover``
(``dv/tb/fb_cover.sv``), which ``tb_top`` instantiates in both builds. A
watcher class (``fb_cover_watch``) reads the pins after each cycle's outputs
have reached the agent models, together with the agents' own state (pending
requests, eviction buffers) and the APB writes of the configuration. Each
cover property fires in a cycle in which the watcher counted its scenario. A
covergroup on REQ counts every request type.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Counted when
   * - snoop_crosses_dirty_eviction
     - A snoop is answered from the eviction buffer of a pending EvictDirty of
       the same agent.
   * - snoop_crosses_clean_eviction
     - The same for a pending EvictClean.
   * - migratory_grant_races_writeback
     - SNP_UNIQUE_FWD_CLEAN (a migratory grant) is answered from the dirty
       eviction buffer of the prior owner.
   * - upgrade_served_with_data
     - An Upgrade is granted with DAT_COMP_DATA, because its copy was taken.
   * - victim_backinv
     - A snoop round of a back-invalidation slot that is not a broadcast,
       while no sweep runs.
   * - victim_under_transaction
     - Such a round, where an agent had a request other than an eviction
       pending on the victim line when the first snoop left.
   * - multicast_over_four
     - One slot snoops more than four agents of one line, short of a
       broadcast (a coarse sharer field in the Large build).
   * - broadcast_invalidation
     - One slot snoops every snoopable agent for one line (SA or tag-lost).
   * - uncorrectable_busy_entry
     - A broadcast of a line that was in flight (a request pending at an
       agent, or a snoop of it unanswered) when a backdoor write changed its
       SF set.
   * - way_drain_upgrade_line
     - During a way drain, a back-invalidation snoops a line that had an
       Upgrade pending at the disable commit.
   * - way_drain_broadcast
     - A broadcast during a way drain.
   * - way_drain_dirty_data
     - Dirty snoop data for a back-invalidation slot during a way drain.
   * - way_drained
     - A bit of ``way_drained_o`` rises.
   * - way_enable_waits_power
     - A way enable is committed while the way's power-good input is low.
   * - offline_monitor_armed
     - An agent goes offline with its ReadExcl granted by the home and no
       StoreExcl sent since.
   * - reset_in_traffic
     - Reset is asserted while an agent has a request pending.
   * - shared_forward, unique_forward, migratory_grant
     - SNP_SHARED_FWD, SNP_UNIQUE_FWD and SNP_UNIQUE_FWD_CLEAN.
   * - request_retried, credit_granted
     - RSP_RETRY_ACK and RSP_CREDIT_GRANT.
   * - store_excl_failed, request_refused
     - RSP_EXCL_FAIL, and any response with ``err`` set.
   * - axi_read_error, axi_write_error
     - RRESP or BRESP other than OKAY.
   * - link_disabled_refused
     - A response with ``err`` set to a request whose agent was online and
       whose line an enabled range of the map held, both in the configuration
       that the watcher takes as committed at the REQ flit. This is looser
       than a LINK_DISABLED refusal, because a malformed request or a resend
       without a grant to such a line also counts.
   * - stash_accepted, stash_declined
     - RSP_STASH_ACCEPT and RSP_STASH_DECLINE on RSP in.
   * - stash_drop_requester
     - A stash that is never offered and names its own requester as target.
   * - stash_drop_target_offline
     - The same for a target that is offline in the active configuration at
       the REQ flit or by the time the drop is counted.
   * - stash_drop_target_going_offline
     - The same for a target whose offline commit was accepted and whose
       operation had not been seen done.
   * - stash_drop_disabled
     - The same for a target whose active stash enable bit was clear at the
       REQ flit.
   * - stash_drop_entry_sa
     - The same for a stash whose line was broadcast from a back-invalidation
       slot after its REQ flit (an entry turned SA).
   * - stash_drop_tag_lost
     - The same for a stash whose set had a broadcast from a tracker slot or
       a backdoor write.
   * - stash_drop_target_named
     - The same for a StashOnce whose target held the line at the REQ flit.
   * - stash_meets_victim
     - A back-invalidation snoop of a line leaves within 12 cycles of the REQ
       flit of a stash of that line that has not been offered. This is looser
       than a stash lookup in the pipe when its line is victimized, which the
       ports do not show.
   * - eviction_answered_early
     - An EvictClean, EvictDirty or WriteClean gets RSP_COMP (``err`` clear)
       while another agent's older request of its line, not retried, is still
       pending. Lines are served in REQ order, so only an early answer behind a
       waiting miss does this.
   * - write_clean_from_unique
     - A WriteClean gets RSP_COMP_DBID outside a known tag-lost set while the
       writer holds the line in M or E (a UX entry).
   * - write_clean_from_shared
     - The same while the writer holds the line in O or S (an SD entry).
   * - write_clean_stale
     - A WriteClean gets RSP_COMP without ``err``.
   * - write_clean_tag_lost
     - A WriteClean gets RSP_COMP_DBID in a set that had a broadcast from a
       tracker slot or a backdoor write.
   * - request_types (covergroup)
     - One bin for each of the 16 request opcodes taken on REQ.

Some definitions are looser than the scenario they stand for, because the
ports do not show the SF way or the tracker state. A victim round and a
broadcast are told apart by the number of agents snooped, and a sweep is taken
to run from an accepted commit with a way or agent-offline change until a STATUS
read shows BUSY clear. The two WriteClean points with data are told apart by
the writer's state in the cycle of the answer, which the writer may already
have taken (M to E, O to S).

A stash counts as dropped when it was never offered, either once an offer
shows that a younger stash of its line was served, or once the testbench has
been quiet for 20 cycles. The watcher matches an offer to the stash of its
line and target whose RSP_COMP or RSP_COMP_DBID named the offer's slot, or
else to the oldest one whose response has not come yet. A drop gets one
reason, from what the watcher saw at the REQ flit (own requester, offline
target, clear enable bit, tag-lost set, named target, in that order), and
otherwise from what came after it (an SA broadcast, a tag loss, or the target
taken offline). The 20 quiet cycles let the broadcast that follows a stash
dropped over an SA entry start first. When the watcher named the reason as
soon as the testbench was quiet, top_stash_drop_sa counted its four SA drops
as tag-lost drops.

``make coverage`` builds every bench with ``--coverage-user``, so the cover
properties and covergroup bins go into the coverage data of each passing
test. ``scripts/coverage.py`` reads them from the merged data file, because
``get_coverage()`` returns 0 in Verilator. It prints every point with its hit
count, the testbench's first and then any cover property from the RTL's
assertion sections, and fails the run for a point at zero unless that point is
listed with its reason. The list is either ``dv/coverage/exclusions.txt``, as
a line ``cover <point> <reason>``, or ``dv/tests/known_issues.txt`` as an entry
of kind ``cover`` under the point's name as printed. Runs that collect no coverage print the points that a
test reached in one ``COVER:`` line of the log.

Coverage results
~~~~~~~~~~~~~~~~

With the proxy, ``make coverage`` as ``bash .ci/run`` ran it on a clean clone of commit
``5037c14`` merged the data of 433 tests and reached 2,524 of 2,544 RTL lines (99.2%), 1,768 of
1,801 branches (98.2%) and 101 of 102 cover points. The two-slice bench is among the merged
benches. The target failed in that run on two items that are now known issues: the Verilator run
of ``sf_pipe_remote_small`` and the cover point ``link_uncorrectable_waiting``, which only the
listed ``top_lsnp_ecc_waiting`` reaches. The paragraph below is the run before the proxy.

``make coverage`` as ``bash .ci/run`` ran it on a clean clone of commit ``359e592``, the merged
sources of WriteClean, the early answers, the address map and the link unit, with an empty
``HOME`` and ``CI=true``, merged the data of 333 tests and reached 2,029 of 2,048 RTL lines
(99.1%), 1,427 of 1,452 branches (98.3%) and 79 of 79 cover points, the four WriteClean points,
``eviction_answered_early``, ``link_disabled_refused`` and the tracker's unlink covers among
them. The three tests listed as known issues (the targets missed with stashes) failed their
targets and were left out. ``fb_link.sv`` and ``fb_link_snq.sv`` are covered by the link unit
bench alone, because the unit is not in the slice. The tables below are those of the release.

The figures below come from ``make coverage`` as ``bash .ci/run`` ran it on a clean clone of commit
``a9ff6d6``, whose RTL is that of the release, with an empty ``HOME`` and ``CI=true``. It merged the
data of all 165 tests, every one of which passed in Verilator.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - ``make coverage``
     - Result
   * - RTL lines
     - 1,695 of 1,716 (98.8%)
   * - RTL branches
     - 1,150 of 1,177 (97.7%)
   * - Cover points
     - 55 of 55 hit

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Testbench cover point
     - Hits
   * - axi_read_error
     - 12
   * - axi_write_error
     - 9
   * - broadcast_invalidation
     - 158
   * - credit_granted
     - 3,296
   * - migratory_grant
     - 174
   * - migratory_grant_races_writeback
     - 8
   * - multicast_over_four
     - 1,221
   * - offline_monitor_armed
     - 2
   * - request_refused
     - 15
   * - request_retried
     - 3,296
   * - reset_in_traffic
     - 12
   * - shared_forward
     - 20,890
   * - snoop_crosses_clean_eviction
     - 1,049
   * - snoop_crosses_dirty_eviction
     - 1,010
   * - store_excl_failed
     - 522
   * - uncorrectable_busy_entry
     - 11
   * - unique_forward
     - 8,810
   * - upgrade_served_with_data
     - 426
   * - victim_backinv
     - 13,354
   * - victim_under_transaction
     - 11,441
   * - way_drain_broadcast
     - 17
   * - way_drain_dirty_data
     - 242
   * - way_drain_upgrade_line
     - 14
   * - way_drained
     - 109
   * - way_enable_waits_power
     - 1
   * - request_types, 13 bins
     - 352 to 63,049 each

The RTL's own cover properties, from the assertion sections of the units, are
reported the same way. An unnamed one is printed as its file and line.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - File
     - Cover property
     - Hits
   * - ``fb_backinv.sv``
     - c_table_full
     - 10,188
   * - ``fb_bi_sweep.sv``
     - c_busy_way
     - 8,853
   * - ``fb_req_ingress.sv``
     - c_grant_going_offline
     - 2
   * - ``fb_req_ingress.sv``
     - c_grant_reclaimed
     - 1
   * - ``fb_req_ingress.sv``
     - c_grant_without_entry
     - 2
   * - ``fb_sf_pipe.sv``
     - unnamed, line 1007
     - 60,205
   * - ``fb_sf_pipe.sv``
     - unnamed, line 1009
     - 2,643
   * - ``fb_sf_pipe.sv``
     - unnamed, line 1011
     - 661
   * - ``fb_sf_pipe.sv``
     - unnamed, line 1013
     - 17,140
   * - ``fb_sf_pipe.sv``
     - unnamed, line 1016
     - 11
   * - ``fb_tracker.sv``
     - cover_sweep_flag_end
     - 2
   * - ``fb_tracker.sv``
     - cover_sweep_flag_left
     - 4
   * - ``fb_tracker.sv``
     - cover_sweep_hold_end
     - 2
   * - ``fb_tracker.sv``
     - cover_sweep_hold_pass
     - 55
   * - ``fb_tracker.sv``
     - cover_sweep_hold_set
     - 58
   * - ``fb_tracker.sv``
     - cover_victim_hit
     - 10,132
   * - ``fb_tracker.sv``
     - cover_victim_withdraw
     - 1,296

cover_sweep_hold_end and cover_sweep_flag_end come from the tracker unit bench
alone, and cover_sweep_flag_left from it and from top_sweep_flag_drop. The
slice cannot make the first two (see the known issues).

Drain and sweep-hold subset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the drain move was merged, we ran ``make coverage`` on top_sweep_hold,
top_sweep_hold_end, top_sweep_hold_release and top_way_drain_load only
(``ONLY``, ``JOBS=2``). The first attempt passed the runner's build limit on
the loaded machine, and the second reused its build. Every test printed
``TEST PASSED``, but the runner failed all four, because an assertion of the
sweep port (``fb_sf_sweep.sv``, line 219) fails at time 0 with Verilator's
random initial values. No data was merged, so the hits below were read from
each test's own data file. The assertion has since been moved into the pipe as
a property that waits for reset, and the run of Coverage results merged all
four tests.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 18 16

   * - Cover point
     - top_sweep_hold
     - top_sweep_hold_end
     - top_sweep_hold_release
     - top_way_drain_load
   * - way_drain_broadcast
     - 0
     - 0
     - 0
     - 4
   * - cover_sweep_hold_set
     - 1
     - 27
     - 23
     - 0
   * - cover_sweep_hold_pass
     - 1
     - 26
     - 22
     - 0
   * - cover_sweep_hold_end, cover_sweep_flag_left, cover_sweep_flag_end
     - 0
     - 0
     - 0
     - 0

top_sweep_hold_release ends ten drain sweeps and two offline sweeps beside
busy contended ways, and leaves them in the middle of the walk. 22 of its 23
holds were released at the next pass of their set, and none counted a release
by the end or the departure of the sweep.

We then ran ``make coverage ONLY='top_sweep_flag_drop' JOBS=2`` on its own.
The test passed, the sweep port assertion no longer stopped the run, and the
make target failed only against the whole-suite figures. The counts below were
read from the test's data file.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Cover point
     - top_sweep_flag_drop
   * - cover_sweep_flag_left
     - 2
   * - cover_sweep_hold_set, cover_sweep_hold_pass
     - 0
   * - cover_sweep_hold_end, cover_sweep_flag_end
     - 0

A flag drops on a pass that leaves the set when the flagged transaction is
still open but its way no longer holds a valid entry. In top_sweep_flag_drop
the ReadOnce's completion pass writes the drained way I, so the next sweep
operation counts the way done, and the ReadOnce still waits on memory.

cover_sweep_hold_end and cover_sweep_flag_end cannot be reached at the top
level. The sweep engine lowers its busy signal only after every set has come
back complete. A sweep operation that flags a way also leaves that way
undone, because drain work on a busy valid way and offline work on a busy live
way are both skipped, and a newly enabled way is not live until the sweep
ends. The last operation on each set therefore flags nothing, and it clears
every flag and hold of the set. A hold needs a flagged predecessor, so none
can start afterwards. Only the tracker unit test tracker_sweep_hold drives
sweep_busy_i low under a standing flag or hold. Both points stay in the known
issues.

The unit benches still count their own scenarios and fail when one did not
happen, and these counts are not in the coverage data:

* sf_pipe_basic needs a victim, a coarse sharer field (Large build), a
  forwarding snoop and a migratory grant.
* sf_pipe_random needs a victim, same-set issue at distances 1 to 4 and an
  all-busy replay, and sf_pipe_set_conflict a back-to-back same-set issue.
* sf_pipe_requests needs a StoreExcl whose monitor changed while it was at P3.
* sf_pipe_bi_full needs a replay for a full back-invalidation table and a
  replay of a lookup whose line has a back-invalidation entry.
* sf_pipe_ecc needs a corrected error report for every injected flip.
* sf_pipe_drain needs a move, a fallback to back-invalidation, a lost body and
  lookups of a moved line one to four cycles behind the move.
* The distance tests need a younger op at every P0 distance from 1 to 7 but 6,
  and an op that waited for a P5 write of its bank.
* sf_pipe_admit needs admitted lookups taken, dropped in PA, sent back to the
  issue port, met by a P5 write of their bank and behind each of the three
  issue sources, and a request of the other pipe.
* sf_pipe_stash needs 17 listed stash outcomes (each pass kind with an offer,
  a deferral, a drop or an entry change) and four migratory grants around
  stashes, and sf_pipe_stash_random at least 20 distinct stash outcomes.

The top-level tests keep their own checks of the same kind (top_evict_crossing,
top_mig_grant, top_victim, top_retry_grant and top_way_enable). The tracker
bench prints counts of chained requests, waits behind a back-invalidation,
victim queries, marks, stale results, replays and cancels, but a zero count
does not fail it.

Random initial state
--------------------

The simulator is four-state, so registers and RAM contents start unknown
there. ``make test-verilator`` builds with ``--x-initial unique`` and runs with ``+verilator+rand+reset+2``,
so every register and memory starts with random values there. The port checks
flag any unknown control output after reset. top_way_enable and
sf_pipe_dead_way fill a way with random codewords and check that no error is
raised while the way is not live.

A test line with ``+initial=zeros`` or ``+initial=ones`` starts every register
and memory of the slice at that value, in the simulator (a two-state run of
``fb_home_slice``, with the options in ``tools/tools.mk``) and in Verilator
(``+verilator+rand+reset+0`` or ``+1``). top_reset_midtraffic,
top_reset_victims and top_reset_midtraffic_small run that way too, with the
suffixes ``_zeros`` and ``_ones``. The test runner fails such a test when the
run has no option for its initial state, and it fails any test whose log holds
a Verilator error report, because Verilator goes on after an assertion below
its error limit and exits 0.

Reset in mid-traffic
--------------------

top_reset_midtraffic runs random traffic for 1,500 to 2,000 cycles, asserts
reset between clock edges for 20 cycles and releases it. Agents, fabric and
reference model are cleared with the slice, and AXI bursts that completed
before reset stay in memory. The test then checks that:

* an APB read of ID in the first cycle after reset completes with one wait
  state and returns the register's value,
* the first REQ credit comes at least 256 cycles after reset, and a waiting
  request leaves in the next cycle and gets E,
* a second round of random traffic runs and the memory image is correct.

top_reset_victims runs the same sequence on one SF set with 40 lines, so that
most grants need a victim. At seed 3 the reset lands while the back-invalidation
table is empty, and at seed 5 (top_reset_victims_s5) while entries are live.
top_reset_backinv does not depend on the seed. The holders of a full SF set
answer snoops 3,000 cycles late, a further ReadUnique to the set starts the
back-invalidation of a victim, and reset is asserted 20 cycles after that snoop
leaves the slice. Every line of the set, the victim included, must then be
granted E by the home, and the memory image must be correct.

Not covered yet
---------------

* No test has a snoop overtake the RSP_COMP of a WriteClean at the ports
  (top_wclean_overtake, above), so the agent model's handling of that
  crossing is not exercised on the slice.
* The reference model does not keep SF entries. It cannot tell a WriteClean
  that missed in a tag-lost set from one served on a stale entry when both
  find the writer in I, so a wrong RSP_COMP_DBID there passes unless a
  directed test checks the answer.
* No WriteClean is crossed by a way drain or an SA broadcast.

* No test sends snoop data after both flits of its line are in.
* The SF pipe bench runs no agent offline sweep, and no lookup in it finds an
  uncorrectable body or an SA entry. These are reached only at the top level.
* The SF pipe bench checks the victim class but not the pseudo-LRU order.
* Each test line runs one fixed seed, and no target repeats the tests over
  new seeds.
* ``make test-verilator`` was not run as a whole on the released sources.
  ``make coverage`` builds and runs every test in Verilator, and passed there.
* The message model checks an offline operation only in runs of at most three
  requests, and an offline operation with a retry in runs of at most two,
  because each spends one of its four requests (protocol notes, Model
  checking). It has no tracker capacity, so the reclaim of credit grants is not
  model-checked.
* An offer that two stashes of one slot can own in the same port messages
  (Stash offers, above) goes to the older stash when it may be offered. A
  slice that offered the younger one there although that one had to be
  dropped would not be caught.
* The message model checks one stash per run, with at most two other
  requests, and leaves out WriteUniquePtl, the stash enable mask, SA entries,
  tag-lost sets, monitors and memory read errors (protocol notes, Model
  checking).
* Two cases of fb_mem_if are reached only in its unit bench. We counted them
  with a probe bound to ``fb_mem_if`` in the runs of the test lines. A cancel
  in the cycle in which a read beat of the same slot is taken occurred 6 times
  in mem_if_cancel_beat and 9 times in mem_if_random. A parked read parked
  again behind a second write occurred 10 times in mem_if_repark. It needs a
  write of a line whose read is pending, which the tracker does not send.
  Earlier probe runs saw neither case in top_rs_random, top_all_random,
  top_rs_random_victims, top_all_random_s6 and top_victim.
* mem_if_read_behind_queued_write holds AWREADY low while a write waits in a
  write port queue of ``fb_mem_wtable``, takes a read of the same line, and
  checks that the read is issued after the write's B and returns the written
  line. A concurrent assertion in ``fb_mem_if`` checks in every test that no AR
  is loaded for a line with a write taken and not yet answered by its B.
