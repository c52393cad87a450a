Design review
=============

The slice architecture was reviewed before design work by reviewers who had no
part in the plan and were given only the requirements and the plan. They worked
concrete cases through it by reading and calculation, and reported only faults
they could show with a failing case. A second review of the protocol rules
reported six more cases, listed as SR-1 to SR-6. Every fix below is part of the
architecture and protocol notes.

The last column names the ``make test`` tests under ``dv/tests`` and
``dv/unit`` that exercise each case, and ``make model`` where a protocol model
checks it. Test results are in the ``make test`` report and are not repeated
here. Of these checks, only ``make model`` was run for this table (both models
passed, see the protocol notes). A test name that appears in the top-level test
list but has no test body yet is not counted as covering.

.. list-table::
   :header-rows: 1
   :widths: 6 32 12 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-1
     - An EvictDirty hands its write to the memory interface and frees its
       tracker entry. A new request reuses the slot and its read data replaces
       the line before the queued W beats leave, so the old address gets the new
       line. A back-invalidation slot fails the same way.
     - data corruption
     - A tracker or back-invalidation entry and its slot live until both W beats
       of every write they made are accepted.
     - top_victim_wready_hold
   * - DR-2
     - An owner with EvictDirty pending gets a forwarding snoop for another
       agent's ReadShared and answers with data to the home. The transaction
       expected no data, drops it and never completes.
     - hang, loss of the only dirty copy
     - The evicting owner forwards a clean copy and sends its dirty data to the
       home in the snoop response. Any snoop response may carry data, and the
       slot always takes it and writes it to memory.
     - top_evict_crossing (ReadShared and ReadUnique racing the EvictDirty),
       make model (fb_protocol.m). Migratory grant racing the EvictDirty: no
       covering test yet.
   * - DR-3
     - In the Large build with more than four sharers, an agent that lost its
       copy sends Upgrade. Its coarse group bit still covers it, it gets unique
       ownership without data, and the owner's dirty data is lost.
     - data corruption
     - An Upgrade is served as an Upgrade only when the entry names the
       requester precisely, otherwise as a ReadUnique with data.
     - make model (precise vector only, case model_upgrade_after_invalidation).
       Large-build coarse case: no covering test yet.
   * - DR-4
     - Agent A arms its monitor with ReadExcl, agent B's far atomic updates the
       line at the home, and A's StoreExcl still succeeds and overwrites B's
       result.
     - data corruption
     - WriteUniqueFull, WriteUniquePtl, every atomic and every grant of E or M
       clear the other agents' monitors on the line.
     - no covering test yet
   * - DR-5
     - Operation X hits a way and snoops. Operation Y, one cycle behind on the
       same set, does not yet see the way busy and picks it as a victim.
     - stale data, inclusion loss
     - Victim candidates exclude every way that an older operation on the same
       set in P5 or P6 hits, allocates or victimizes.
     - sf_pipe_set_conflict, make model (fb_sf_pipe.m), top_rs_random_victims
   * - DR-6
     - A request is admitted in the cycle in which P4 picks its line as a
       victim, neither compare sees the other, and the request reads memory
       before the dirty data is written back.
     - data corruption
     - The victim line is in the admission compare from the next cycle, and
       the victim compare includes the request admitted in the same cycle.
     - tracker_same_cycle_victim
   * - DR-7
     - WriteUniquePtl data arrives before the owner's dirty line or the memory
       data, and the later full line overwrites the merged bytes.
     - data corruption
     - The data buffer id of a WriteUnique or an atomic is sent only after every
       snoop response is in, and for an atomic only after the old line is in
       the slot. A partial write with no dirty copy goes to memory with its
       strobes.
     - no covering test yet
   * - DR-8
     - A double-bit error hits the tag of a way that holds a modified line. The
       way is invalidated, another agent's read misses and gets stale memory,
       and the owner's later EvictDirty is treated as stale.
     - data corruption
     - The set is marked tag-lost. There every miss first broadcasts
       SNP_CLEAN_INVALID for its own line, and an EvictDirty that misses is
       taken with its data.
     - no covering test yet
   * - DR-9
     - A way is disabled while eight agents contend for a lock line in it. The
       sweep finds the way busy, the next chained request takes it again before
       the sweep returns, and the commit never completes.
     - reconfiguration hang
     - The busy entry is flagged, and the line's next chained request waits
       until the sweep operation for the set has passed P4. A sweep operation
       takes one back-invalidation entry and the set is revisited until empty.
     - no covering test yet
   * - DR-10
     - A powered-down way returns random codewords, which raise fatal errors or
       create SA entries for invented addresses.
     - false fatal errors, spurious invalidations
     - Only live ways are selected, corrected and checked. A way being enabled
       becomes live when its initialization sweep finishes.
     - sf_pipe_dead_way (disabled way with random contents). Enable under
       traffic: no covering test yet.
   * - DR-11
     - With a 32-entry write table and a 200-cycle memory, writes reach only
       0.16 lines per cycle, below live traffic plus a way drain.
     - missed target
     - 128 entries, 0.64 lines per cycle, more than AXI W carries.
     - no covering test yet (way-disable target at 200-cycle memory latency)
   * - DR-12
     - A migratory grantee that gets dirty data is always in M, so a later snoop
       never finds it clean and the counter never decays. Read-mostly and
       spinning-waiter lines ping-pong.
     - missed target
     - The prior owner forwards the line clean (E) and writes its dirty data
       back through the home, so the grantee stays clean until it writes.
     - no covering test yet
   * - SR-1
     - A far atomic, CleanInvalid, ReadExcl, or an Upgrade by a dirty owner in a
       tag-lost set comes from an agent that holds the line dirty. The requester
       is left out of the snoop targets, its dirty data is never collected, and
       memory goes stale.
     - data corruption
     - Every request except an Upgrade (or StoreExcl) served as an Upgrade
       snoops the requester like any other holder, without forwarding, when the
       entry covers it. Broadcasts include the requester.
     - make model (fb_protocol.m, CleanInvalid only, case
       model_clean_invalid_requester). Atomics, ReadExcl and tag-lost Upgrade:
       no covering test yet.
   * - SR-2
     - On an offline commit the sweep passes a set before an admitted request of
       the agent installs a line there. The agent ends offline holding a line
       that no entry names.
     - inclusion loss, stale data
     - After the commit the agent's new requests other than evictions are
       refused. The sweep starts only when every admitted transaction of the
       agent that can install a line has completed.
     - make model (fb_protocol.m, case model_offline_install)
   * - SR-3
     - A late EvictDirty is taken with its data while a coarse group bit still
       covers the agent, or in a tag-lost set, and overwrites newer data.
     - data corruption
     - Eviction data is asked for only when the owner pointer names the evicting
       agent. An agent whose eviction buffer has answered a snoop sends the data
       with every byte enable clear, so the home writes nothing.
     - no covering test yet (coarse groups and tag-lost sets are not in the
       protocol model)
   * - SR-4
     - A dirty eviction from an agent going offline is refused, and the agent
       drops the only copy.
     - data loss
     - EvictClean and EvictDirty from the agent are accepted until its offline
       operation completes. Only its other requests get errors meanwhile.
     - make model (fb_protocol.m, case model_offline_evict)
   * - SR-5
     - The offline sweep removes the agent from a coarse-vector entry, the group
       bit stays, and the sweep finds the same entry again forever.
     - reconfiguration hang
     - The sweep operation carries the ways already handled in the set
       (``pipe_op_t.sweep_done_ways``). Each way is handled once per offline
       sweep, busy ways stay pending, and the sweep moves on when the mask is
       full.
     - no covering test yet (coarse groups are not in the protocol model)
   * - SR-6
     - Way enable starts the initialization sweep while the way's SRAMs are not
       yet powered, so the writes are lost and the way goes live with random
       contents.
     - false errors, invented entries
     - A power-good input per way (``way_power_good_i``). On enable the drained
       output is cleared, the slice waits for power-good, and only then starts
       the initialization sweep.
     - no covering test yet

The protocol model also found two faults outside this review, both in the
agent offline operation.

* The operation could complete while a victim back-invalidation allocated
  before the sweep was still snooping the agent. The operation now also waits
  for every back-invalidation in flight when the sweep passes its last set
  (directed case model_offline_victim_snoop).
* The sweep could pass a way that another agent's CleanInvalid had just written
  I while its snoop to the offline agent was still on its way. A transaction now
  holds its way until it completes, and the sweep leaves a busy way pending even
  when it is invalid (directed case model_offline_cleaninvalid_snoop).

Both are checked by ``make model``. The directed cases have no test body yet.
