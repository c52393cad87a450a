Slice architecture
==================

A Firebrat-HN slice is the point of coherence for the lines that hash to it. It
keeps an inclusive snoop filter (SF) over the private caches of the agents, orders
every request per line, snoops and forwards, and is the only AXI4 master for its
lines. Everything runs on one clock (``clk_i``, about 384 MHz, 2.6 ns) and one
active-low reset, released through ``fb_rst_sync``. The ports are described in
the interface notes and the message rules in the protocol notes.

Builds
------

One package parameter in ``fb_pkg`` selects the build, and every size derives
from it.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - 
     - Large
     - Small
   * - Agents
     - 64 (6-bit id)
     - 16 (4-bit id)
   * - SF geometry
     - 16 ways x 2,048 sets
     - 8 ways x 2,048 sets
   * - Tracker entries
     - 96
     - 48
   * - Back-invalidation entries
     - 16
     - 16
   * - Sharer field
     - owner pointer, four 6-bit pointers, overflow to 16 group bits of 4 agents
     - owner pointer, precise 16-bit vector
   * - Data buffer slots
     - 112
     - 64

A line address is 42 bits. The set index is line bits [10:0] and the tag the
remaining 31 bits. Set bit 0 selects the pipe and set bits [2:1] the bank.

Units
-----

::

   APB4 <--> fb_cfg ---- fb_cfg_t and masks to every unit       fb_mem_if <--> AXI4
               ^ | sweep_cmd_t                          mem_read_t ^    | R data
               | v                                     mem_write_t |    v
   REQ in --> fb_req_ingress -- req_info_t --> fb_tracker ---------+   fb_databuf --> DAT out
   RSP out <------------ retry, grant, RSP ---- |   ^   dat_send_t ---->  ^  |
                                      pipe_op_t |   | pipe_result_t       |  | dat_arrival_t
                                                v   |                     |  v
                          fb_sf_pipe[0], fb_sf_pipe[1] <-- pipe_op_t -- fb_backinv
                                |  backinv_req_t ------------------------>  |
                    snoop_job_t v                                           | snoop_job_t
   SNP out <----------------- fb_snoop <------------------------------------+
   RSP in  -----------------> fb_snoop --> snp_summary_t to tracker and backinv, CompAck to tracker
   DAT in  -----------------> fb_databuf <--> fb_atomic (ALU, exclusive monitors)

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Job
   * - fb_req_ingress
     - Takes REQ flits and returns their credits, decodes (``req_info_t``),
       refuses offline and malformed requests, applies the per-class admission
       check, answers RSP_RETRY_ACK and later RSP_CREDIT_GRANT.
   * - fb_tracker
     - One entry per transaction (the entry index is its slot). Compares each
       admitted line with every active entry, every back-invalidation entry and
       the registered P5 victims, chains same-line requests, issues pipe
       operations (``pipe_op_t``), acts on ``pipe_result_t``, queues memory
       reads and writes, sends data (``dat_send_t``) and drives RSP out.
   * - fb_sf_pipe
     - Two instances, even and odd sets. Reads, corrects, compares and updates
       the SF, decides each request by the protocol tables, and sends snoop
       jobs, victims and monitor updates.
   * - fb_snoop
     - Expands ``snoop_job_t`` target sets, sends one SNP flit per cycle, counts
       responses per slot and reports ``snp_summary_t``. Passes CompAck to the
       tracker.
   * - fb_backinv
     - Sixteen back-invalidation entries and the reconfiguration sweep engine.
   * - fb_mem_if
     - AXI4 master with the speculative read queue, read cancel and the
       128-entry write table.
   * - fb_databuf
     - One line per slot, partial-write merge, DAT out and AXI W data.
   * - fb_atomic
     - Far-atomic ALU and one exclusive monitor per agent.
   * - fb_cfg
     - APB registers, shadow and active ``fb_cfg_t``, commit, error log,
       counters and interrupt.
   * - fb_link
     - Link port to the remote home: link credits, the LSNP queue, link
       answers by slot (see Forwarding to a remote socket's home node).

Directory entry
---------------

Each entry is two SECDED codewords, so an uncorrectable error in the body still
leaves a trusted tag.

.. list-table::
   :header-rows: 1
   :widths: 16 60 24

   * - Codeword
     - Fields (Large)
     - Bits
   * - tag
     - tag 31, state 3 (``dir_state_e``)
     - 34 + 7 check
   * - body
     - owner 6, sharer field 29 (``sharer_large_t``), ``mig_t`` 4
     - 39 + 7 check

In the Small build the body holds a 4-bit owner, a 16-bit vector and ``mig_t``,
24 data bits and 6 check bits. A way of a bank is one 256x128 macro with one
entry per row (tag codeword in the low bits, then the body codeword). The tree
PLRU state of a bank (15 bits Large, 7 Small) and three copies of the tag-lost
mark sit in one 256x32 macro, forced to a macro by the RAM wrapper. The PLRU
state has no ECC, because a corrupted value only changes the victim choice. The
tag-lost mark is read by majority vote.

A way is live while it is enabled, and after it is disabled until its drain
sweep completes. Only live ways are selected, compared, corrected and checked.
A newly enabled way becomes live when its initialization sweep completes.

SF pipe
-------

Each pipe accepts one operation per cycle from four sources, highest priority
first: completion passes and replays, sweep operations within their share (one
slot in every ``sweep_share`` cycles while lookups wait, every idle slot
otherwise), lookups from the tracker's issue port, and the request that is being
admitted in this cycle.

Each tracker and sweep source has a hold register in front of P0, and the ready
signals come from registers and never from the operations offered. The sweep
operations leave registers of the sweep engine. The sweep source is ready
whenever its hold register is empty, and an operation that wins at once reaches
P0 in the cycle it is accepted. The two tracker sources leave the tracker's
arbiters through logic, so their operations are captured at the pipe's border.
An accepted operation goes into the hold register and competes from the next
cycle, and a second register behind it takes one more operation while the first
waits. These sources are ready while the second register is empty, so each still
delivers one operation per cycle. An operation that does not win P0 (a higher
source won, or its bank is written at P5) waits in the hold register and goes
ahead of the next operation of its source.

The admitted request has no hold register. The pipe reads it from the ingress
(``admit_valid_o``, ``admit_req_o``) together with the tracker's free flag and
the slot that the tracker gives to the next admitted request. The request, the
flag and the slot are register outputs. The valid comes from the ingress's
admission logic late in the cycle, so the choice is made without it and the
valid only selects at the end. The request is a candidate when the ingress
offers it, the tracker shows a free entry and its set belongs to the pipe. It
competes as a lookup, below the issue port, and it is taken only when no
operation of the issue port waits in its hold register.
The hazard compare of the admission cycle is not known to the pipe in that
cycle, so the lookup is chosen on speculation. In the next cycle the tracker
tells the pipe from a register whether the request matched nothing
(``admit_clear_o``), and the pipe tells the tracker from a register whether it
took the lookup (``admit_taken_o``). A lookup that was taken but is not clear is
dropped in PA, before anything acts on it, and its read is wasted. A clear
request that was not taken goes back to the tracker's issue port and competes
from the cycle after. The tracker does not load a new request straight into
its issue register.

Every pin of every SF macro (address, chip enable, write enable, write data, for
the way macros and the PLRU macro) is driven from a register with only buffers
between register and pin. The choice between the read of P0, the write of P5 and
the initialization is made in front of these registers. The address and write
enable registers are kept per bank and per group of four ways, the chip enable
registers per bank and way, and the write data registers per way, shared by the
four banks. Only a way whose chip enable is set is read or written, so a write
touches only the ways that it changes, whatever the other ways of its group hold
in the shared data registers, and a way that is not live is never selected. A
read or write chosen in a cycle therefore reaches the macro in the cycle after,
and the macro samples it at the end of that cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - P0
     - Arbitrate, check the bank conflict, load the macro pin registers of the
       bank with the read of every live way and the PLRU macro.
   * - PA
     - Macro address from the pin registers, sampled at the end of the cycle. An
       admitted lookup that is not clear is dropped.
   * - P1
     - SRAM read, outputs registered. Busy query to the tracker
       (``busy_query_set_o``).
   * - P2
     - SECDED decode of every tag and body codeword. Busy answer from the
       tracker. Monitor query of a StoreExcl. P3-entry bypass.
   * - P3
     - Tag compare against live ways, hit vector, victim candidate masks.
       Monitor answer, with the P4 monitor updates of both pipes in this cycle
       applied. P4-entry bypass.
   * - P4
     - Victim select from the candidate masks, decision table with
       ``fb_sharer_enc`` and ``fb_migratory``, monitor update, result to the
       tracker, snoop job. The back-invalidation request (victim, SA hit, sweep
       removal or uncorrectable body) is chosen and registered.
   * - P5
     - Encode the changed ways and the PLRU state and load them into the pin
       registers of the bank, with the write-back of any way that had a
       corrected error. Back-invalidation request to ``fb_backinv``, and its
       line to the tracker for the victim compare and the admission compare.
   * - P6
     - Macro write from the pin registers, sampled at the end of the cycle.
       Holds the result for the bypass.
   * - P7
     - Write history, one cycle. Holds the result for the bypass.

Stalls and bypasses are exactly these.

* P0 never chooses a read of the bank that P5 writes in the same cycle, because
  both would load the same pin registers. The operation waits in the hold
  register of its source. An admitted lookup of that bank is not a candidate,
  so it goes to the issue port and reaches P0 three cycles after its admission
  at the earliest. There is no other stall.
* The P3-entry bypass is a mux in front of the P3 register, so it acts in the
  cycle in which the operation is in P2. For each way, and for the PLRU row
  (the PLRU state with the tag-lost mark), it takes the value of the youngest
  older operation on the same set that is in P4 (its result at the end of that
  cycle), in P5, in P6 or in P7, else the operation's own read. The row is
  written whole, so a mark set by an older operation is never written back
  unmarked. When the set comes from an older operation, the error flags of the
  operation's own read are dropped with it, because the older operation read the
  same or newer rows and has already corrected, invalidated, counted and logged
  what they held. Only flags of the operation's own read act.
* The P4-entry bypass is a mux in front of the P4 register, acting while the
  operation is in P3. It takes the result of the operation one cycle ahead
  (then in P4) when that operation is on the same set, and drops the error
  flags of the operation's own read in the same way.
* The victim candidate masks are built at P3 and registered into P4. They leave
  out every way in the busy mask and every way that an older operation on the
  same set hits or changes: the operation one cycle ahead through its P4 result
  (as in the P4-entry bypass), and the operations two to four cycles ahead
  through the P3-entry bypass. A way is changed when the operation allocates,
  victimizes, moves or invalidates it, writes a new entry into it, or acts on an
  uncorrectable error in it (a way invalidated for a lost tag, an entry turned
  SA). The write-back of a corrected error does not count. A way invalidated for
  a lost tag is therefore not allocated by a lookup one to four cycles behind,
  which replays instead when no other way is free. The busy mask is asked for at P1
  and answered at P2. It shows every tracker entry whose first pass ended at
  least one cycle before the answer, so it covers the operations three and
  more cycles ahead.
* The hit entry's content, the requester's flags in it (owner is the
  requester, named, covered, sharers empty with and without the requester, and
  the migratory grant check with the configuration read at P3) and the whole
  stash case are decided from the P3 view before the P4-entry bypass and
  registered into P4. The stash case holds the first pass, its drop, own,
  allocate and share, the completion, offer and answer passes, the offer-pass
  drop, the decline, the add, the target's UX ownership and cover, and the
  grant. At P4 the base rows hold no stash logic, and one final select chooses
  the stash rows over them. P4 still checks the hit entry for SA and the
  tag-lost mark, and either demotes a kept stash to a drop. The P3 view stays
  good for P4 because the operation one cycle ahead can only move the hit
  entry with its content or back-invalidate it, which replays this lookup, the
  way of an offer or answer pass is busy, so only an error changes it, and an
  error that the operation ahead finds in its read is also in this operation's
  read. This took the stash rows off the P4 path to ``result_o``, which they
  had made about 25 cells deep (Large +53 registers, Small +37).
* A StoreExcl asks its monitor at P2 and gets the answer at P3, as the monitor
  stood after the updates of the P2 cycle. At P3 the pipe applies the P4 monitor
  updates of both pipes in that cycle, pipe 0 first as in ``fb_atomic``, so the
  answer registered into P4 is the monitor state at the check.
* A lookup is replayed when its line was victimized by an operation one to four
  cycles ahead, when its line has a valid back-invalidation entry at P2, when
  every candidate way is busy or excluded, or when ``fb_backinv`` has no free
  entry for a needed back-invalidation. Each pipe compares the free count of
  ``fb_backinv`` at P3, and its request leaves P5 two cycles later. The
  pipe's own requests sent from P5 in the P3 and the P4 cycle count as taken,
  and so does the other pipe's request of the P3 cycle. The other pipe's
  request of the P4 cycle is not known in time, so each pipe flags from P4
  whether its operation there has an entry (``bi_may_o``), and the other pipe
  counts one request whenever the flag was set in the P3 cycle of its own
  operation. Both pipes can also send in the same cycle, and one of them
  holds the turn. The holder needs one free entry beyond those counted. The
  other pipe needs two while the holder has an operation in P3 or waits, and
  one otherwise. The compares for one and for two entries are registered at
  P3, and P4 only chooses between them by whether its own request leaves P5
  in that cycle. The table is therefore never over-allocated. A pipe waits
  from the P4 cycle in which a lookup or a sweep operation found no entry
  until it next sends a request, even when the operation that waited has been
  served in the meantime. ``fb_backinv`` keeps the turn in a register and
  passes it to a waiting pipe whenever the holder does not wait. A waiting
  pipe therefore gets the turn at once, or after the holder's next request
  when the holder waits too, and keeps it while it waits, so the next entry
  that frees is left to it. The tracker
  reissues a replay on the high-priority port once the cause may have cleared.
  A lookup whose line was victimized waits for the release of that
  back-invalidation. A lookup that found every candidate busy, or no free
  back-invalidation entry, waits for the next release of any back-invalidation
  entry or the next tick of a free-running 8-cycle timer, whichever comes
  first, and tries again. Such a lookup therefore replays again and again for as
  long as its set stays busy, at most once per 8 cycles unless releases come
  faster, and PERF13 counts every replay.

With these rules an operation sees every older write on its set. The macro
samples an operation's read at the end of its PA cycle and an older operation's
write at the end of that operation's P6 cycle. The operations one to five cycles
ahead write after the read and reach it through the bypasses, the one six cycles
ahead would write in the read's own cycle and is kept off by the stall, and
anything older is in the SRAM. A line victimized by an operation five or more
cycles ahead has its back-invalidation entry by the time the lookup reaches P2.
The pipe model in the protocol notes checks this cycle by cycle. Reading the
P3-entry bypass as a mux in the P3 cycle misses the operation five cycles ahead,
which the model shows.

For a remote line the P3 socket view (``fb_sf_link_view``) registers the
socket state, whether the row needs the link and the row of a link snoop. At P4
``fb_sf_link`` lays the socket changes and the link-snoop rows over the request
rows with selects on those registered signals only. A lookup that needs the
link reports ``link_req`` with its hit way and writes nothing.

The candidates are the live, allocatable ways that are neither busy nor
excluded. Victim selection takes an invalid candidate first, else the PLRU
choice among candidates in UX state, else the PLRU choice among all
candidates. A way is busy while a tracker entry that hit or allocated it at its
first pass has not completed, whether or not the way is still valid.

Admission
---------

The REQ port queue of ``fb_req_ingress`` ends in a head register, which is
loaded straight from the link when the queue behind it is empty. The head is
decoded as it is loaded, so ``admit_req_o`` leaves from flops. In the cycle
after the flit arrived, the ingress offers the head to the tracker without
looking at ``trk_free_i``, and both units take it in a cycle where the tracker
shows a free entry. The offer depends on ingress flops only and the free flag
on tracker flops only, so no path crosses the border twice.

The ingress works from its own copies of the agent masks and the class
reservations, one cycle behind ``fb_cfg``, and keeps the occupancy of each
class (entries held plus unused grants) and its overflow past the class
reserve in registers, so the room check only adds the overflows. The reserve
that the room check uses is the backed reserve, which follows a lowered
reservation at once and a raised one as free entries allow, one class a cycle,
lowest class first. The plain shared limit and the gateway limits are formed
from the committed reserves. Retries, credit grants and refusals leave the
ingress from a register, one cycle after the decision, and the RSP out merge of
the tracker answers them with a ready built from its own flops.

While the link is enabled, the ingress counts the gateway's requests in tracker
entries and its unused grants given since the enable apart from every class, so
no class reserve holds them. The gateway can go up to the limits of the backed
reserves only while it holds less than its reserve, or to take a write-back
while it holds none, and a raise step leaves those entries free. Each tracker
entry keeps two marks of its request, gateway and write-back, from
``admit_mark_o`` and returns them on ``release_mark_o`` with
``release_valid_o``, so the count sees which freed entries were the gateway's
and which of them were write-backs. A link snoop's entry has no marks. The
gateway's excess over its reserve and its two open flags are registered from
the next count, so they do not lengthen the path through the raise step. The
gateway is never a class candidate for a grant and never makes the fresh
requests of its class wait, so a gateway request without room holds back no
other agent. Its retried requests are granted on a path of their own.

The ingress tells ``fb_cfg`` from a register (``reserve_raise_o``) while any
class reserve is still below its committed reservation. The flag shows a
commit from the third cycle after the commit cycle, so ``fb_cfg`` waits two
cycles before it reads the flag, and keeps a commit that raises a reservation
in flight until the flag is low.

A speculative read claims the read register of the tracker's memory port in
its admission cycle, ahead of any demand read. The hazard compare only drops
the claim. The read is built from its entry, which is written in the same
cycle, and is offered to ``fb_mem_if`` in the next one. A read register still
held by the memory interface refuses the claim, and the request then reads on
demand after its first pass. The performance events of both units leave from a
register, one cycle after they happen.

Per-line serialization
----------------------

The tracker compares each admitted line, in the admission cycle, against every
active entry, every valid back-invalidation entry and the P5 victim registers of
both pipes.

* A line that matches an active entry becomes the tail of that line's chain and
  waits until the entry ahead completes. Chained requests never read
  speculatively.
* A line that matches a back-invalidation entry or a P5 victim waits for the
  release of that back-invalidation.
* Every entry keeps the slot of the head of its line's chain and a flag that
  follows the head's results. The flag is set while the head's last first
  pass missed outside a tag-lost set and replayed for want of a way or a
  back-invalidation entry, and the head waits for no back-invalidation and no
  snoop. An entry takes both from the entry it was chained to in the cycle
  after admission, and when a head frees, the entry behind it becomes the head
  of the others. An EvictClean, EvictDirty or WriteClean behind a flagged head
  is answered RSP_COMP from the normal response port and frees without a pass
  (protocol notes, Progress). The flag is read from its register, so the
  answer is decided before any later pass of the head can allocate. An entry
  freed from the middle of its chain points its successor at its own
  predecessor. A freed tail gives the tail back to the entry ahead, unless a
  request of the line is admitted in that cycle, which is then chained to the
  entry ahead.
* A line that matches nothing has its lookup chosen by its pipe in the
  admission cycle when the pipe has nothing else to do (see SF pipe), and
  otherwise issues from the tracker's issue port. If it reads data and
  speculation is on, it queues a speculative read at once.
* A victim chosen at P4 in cycle t leaves P5 for ``fb_backinv`` in cycle t+1.
  In t+1 its line is compared with every entry that has not done its first
  pass, including an entry whose first-pass result arrives in t+1 and the
  request being admitted in t+1. A match waits for the back-invalidation, drops
  any speculative read data, and looks up again. In t+1 the line is also in the
  admission compare as the P5 victim, and from t+2 as a back-invalidation
  entry.
* A request admitted in cycle t meets neither compare in t. In t+1 the victim
  compare marks its entry, and from t+2 the mark withdraws its lookup from the
  issue register. A lookup that the pipe chose in t from the admission reaches
  P2 in t+3, when the line already has its back-invalidation entry, so it
  replays. A lookup that still reaches P2 while the line has a
  back-invalidation entry replays, and one that the pipe took before the mark
  comes back stale and is made again after the release.
* The pipe itself replays a lookup whose line an older operation of its set
  chose as a victim while the lookup was between P2 and P4 (the P2 compare
  against the victims of P4 to P6 and the back-invalidation entries, and the
  P3 compare against the victim of P4), and a replayed pass writes and snoops
  nothing and is counted only as a replay. The tracker's stale check stays behind it as a second guard.
  No stash sends its offer from a first pass (protocol notes, Cache stashing),
  so a stale pass never carries an offer whichever of the two catches it. The
  tracker asserts this, and top_stash_close_victim_full and its neighbours
  sweep a stash 1 to 9 cycles behind the miss that victimizes its line.

Link snoops are taken from the link unit into four reserved entries, at most
one every second cycle and only in a cycle where the ingress is held. A link
snoop joins its line's chain ahead of chained requests that have not started.
It waits behind an earlier link snoop of the line and behind a transaction
with local work open, and passes a link-first transaction and one with only
its own link requests open (protocol notes, Passing rule).

A tracker entry and its data buffer slot live until the transaction is
complete: every snoop response in, all data sent, the CompAck received where one
is due, every memory read returned (or dropped), and both W beats of every write
accepted. The first pass writes an entry that names a superset of the holders
once the transaction ends. Where the snoop responses change that (owner found
clean, dirty-read flag, migratory decay, owner answered from its eviction
buffer), the transaction makes a completion pass through its pipe.

Snoops and direct transfer
--------------------------

``fb_snoop`` takes jobs from both pipes and from ``fb_backinv``, one job per
slot at a time, and expands the target set (owner pointer, sharer pointers or
vector, coarse groups, or every agent for a broadcast). It removes the excluded
agent (the requester of an Upgrade served as an Upgrade) and agents that are no
longer snoopable, and sends one SNP flit per cycle, so a broadcast takes 64
cycles in the Large build. A job has one opcode. A forwarding opcode is only
used when the owner is the single target, so the rest of a job never forwards.

The summary per slot records whether any response carried data, whether the
owner was dirty (data to the home, a forward in M, or kept O), whether the owner
forwarded, and the state the owner kept. It also records whether snoop data with
a byte enable set is in the slot, which is what a back-invalidation of a remote
line collects for its socket eviction. A forwarding snoop answered without a
forward makes the tracker send the data itself.

Back-invalidation and sweeps
----------------------------

A back-invalidation entry takes a line, a target set and a reason
(``bi_reason_e``). It sends SNP_CLEAN_INVALID through ``fb_snoop``, collects
dirty data into its own slot, writes it with the byte enables as strobes, and
frees after both W beats are accepted. The two pipes share the entries by the
rule and the turn given in the SF pipe section, and ``fb_backinv`` keeps the free
count and the turn in registers.

The entry decodes the address map for every line it takes. A remote line never
uses the memory interface. Once its snoops are in, the entry sends the socket
eviction on the link with class 0 (EvictDirty with collected data, else
EvictClean, or WriteClean when an offline removal leaves other holders), sends
its two DAT_EVICT_DATA flits through the data buffer after RSP_COMP_DBID, and
frees once the answer is complete. A refused eviction waits for a class-0 grant,
which goes to the lowest waiting entry.

The sweep engine walks all 2,048 sets once per reconfiguration, one
``PIPE_SWEEP`` operation per set into the pipe that owns it, and revisits a set
until the pipe reports it complete. Sweep operations enter the pipe through the
sweep source's hold register like any other source, and the pipe reports a
set's progress from P5, one cycle after the operation's P4. Neither the sweep
port's ready nor the report depends on a pipe input in the same cycle. A sweep
operation takes at most one
back-invalidation entry. It drains valid entries of disabled ways, removes an
offline agent from every entry that covers it, and writes newly enabled ways
invalid. A drain first tries to move the entry. When a valid entry of a draining way is
not busy, the sweep operation copies it at P4 into a free way of the same set and
writes the draining way I, both at P5, with no snoop. The holders keep their
lines, so a move costs one pipe slot and nothing on SNP or RSP in. A free way is
an invalid way that is live, enabled for allocation, not busy and not hit,
allocated or victimized by an older operation on the set, which is the same
exclusion that the victim candidate masks apply. The lowest such way is taken, and
a way whose tag had an uncorrectable error in the same read is never free.
The moved entry keeps its tag, state, owner, sharers and migratory field, and
both codewords are encoded anew from the corrected entry. The PLRU state and the
tag-lost mark are left as they are. One entry moves per visit, and the sweep
revisits the set as before. The visit reports the set complete when no draining
entry is left after its own writes, so a set whose last entry moves needs no
further visit.

The draining way is held to the same rule as the free way. While it holds a
valid entry, it stays pending, and its tracker entry is flagged, while it is in
the busy mask or an older operation
on the set one to four cycles ahead hits, allocates or victimizes it. A
transaction that has just hit the entry therefore finds it where its completion
pass writes it. The move's two writes take precedence over a corrected-error
write-back of the same ways in the same P5 write.

An entry with no free way in its set is back-invalidated with all its holders
(``BI_DRAIN``). An SA entry is back-invalidated in the same way, with a
broadcast, and is never moved. An entry whose body had an uncorrectable error in
the same read is not moved either and is handled like any uncorrectable body
error (SA, broadcast, error logged), because its holders are unknown. When a
sweep also takes an agent offline, the free way that takes a moved entry loses
its mark in ``pipe_op_t.sweep_done_ways``, and a moved entry that covers the
agent keeps the set open, so the next visit removes the agent from the entry in
its new way. PERF16 counts the moved entries and PERF17 the drain
back-invalidations. Both count at P4, where the sweep operation's move or
back-invalidation is final, so an operation that waits for a back-invalidation
entry and visits the set again counts once.

The move writes two ways of the set from P5, so the bypasses carry it like any
other result. A younger operation on the set takes both ways from the P4 result,
from P5, P6 or P7, and a lookup of the moved line one to five cycles behind
finds it in its new way. An older operation that allocates the free way in the
cycles before takes it out of the free ways through the same exclusion, and a
younger one sees the target as allocated by an older operation.

A busy way with sweep work is left pending, its tracker entry is flagged, and
the line's next chained request is held until the sweep operation for the set
has passed P4. For the offline sweep a busy way has work even when it is
invalid. For a drain only a valid busy way has work. A draining way that is
busy but invalid is done at once, because no first or completion pass writes a
valid entry into a way that its transaction left invalid (a completion pass
changes only an entry in SD or UX, or the SC entry to which an accepted
stash adds its target), so nothing can come back into the way. Every sweep operation on the set renews the
flag, so it drops once the sweep no longer finds the way busy with work, and
every flag and hold drops when the sweep ends. A sweep that has left the set or
ended therefore holds no request. An invalid way can be busy because a
CleanInvalid, WriteUnique, atomic or eviction writes its entry I at the first
pass while its snoops may still be on their way, and the offline sweep must not
pass such a way while one of those snoops may still reach the agent.

For the offline sweep, ``pipe_op_t.sweep_done_ways`` holds the ways already
handled in the set. Each way is handled once, busy ways stay pending, and the
sweep moves on once the mask is full, because an entry whose coarse group bit
still covers the agent would otherwise be found again forever.

Reconfiguration points:

.. list-table::
   :header-rows: 1
   :widths: 22 42 36

   * - Change
     - Applied
     - Complete when
   * - Migratory mode, threshold
     - next operation entering P4, both pipes
     - at once
   * - Class reservations
     - admission decisions from the second cycle after the commit
     - at once for a lowered reservation, and for a raised one once free
       entries back it, at the latest when the transactions admitted before
       the commit have closed (STATUS.RESERVE_PENDING until then)
   * - Link enable
     - admission from the second cycle after the commit, every class
       reservation closed and grown again as for a raise
     - once free entries back every class reservation (STATUS.RESERVE_PENDING
       until then), at once when none is set
   * - Way disable
     - allocation mask at once, the way still hits until drained
     - drain sweep and its back-invalidations done, ``way_drained_o`` set
   * - Way enable
     - ``way_drained_o`` cleared, wait for ``way_power_good_i``, then the
       initialization sweep
     - sweep done, the way is live and allocates
   * - Agent offline
     - new non-eviction requests refused from the second cycle after the
       commit, monitor cleared, wait for the agent's
       line-installing transactions, then the offline sweep
     - sweep done, every back-invalidation in flight at its end freed, no
       transaction of the agent left. Evictions accepted until then, and the
       agent leaves ``agent_snoopable_o`` and ``agent_evict_ok_o``.
   * - Agent online
     - admission from the second cycle after the commit, included in snoops
     - at once
   * - Stash enable
     - admission from the second cycle after the commit, the bit recorded in
       the admitted request
     - at once

A commit while another is in flight, or of an invalid configuration, is
rejected. So is a commit that takes an agent offline while a set is tag-lost,
because the offline sweep works from entries and cannot find the agent's lines
of that set. fb_cfg counts a set as tag-lost for this check from the cycle after
an ECC_TAG_UNCORR event reaches its error input until reset.

An offline operation that is already in flight when a tag is lost still
completes, and fb_cfg reports it with STATUS.OFFLINE_TAG_LOST, one fatal
OFFLINE_TAG_LOST event per agent and the ERROR interrupt, as before. An event in
the completion cycle counts. Its agents then keep their bits in
``agent_snoopable_o`` and ``agent_evict_ok_o``, so tag-lost broadcasts still
reach them and their EvictDirty is still taken. The bits are cleared only by
reset, and bringing the agent online again leaves them set. The REQ ingress
treats such an agent as one whose offline operation still runs, so it refuses
its other requests and does not reclaim its grants.

Memory interface and ordering
-----------------------------

Speculative and demand reads share one AR queue. A queued read can be
cancelled, and the data of a cancelled read already issued is dropped on
return. Every read reports its completion to the tracker, dropped or not.
The read at the head of the queue and the reads parked behind a write keep
their cancel flag beside them, so the completion of a cancelled read leaves
the unit through a short path from registers.

The tracker and ``fb_backinv`` each have their own two-entry write queue, and
the write table takes the two queue heads in round robin. The ready of each
write port comes from its queue count alone.

Writes of one line reach memory in the order they were taken on the ports,
with port 0 counted first when both ports take a write in the same cycle. Each
queue entry keeps one bit per entry of the other queue, set when the write is
taken if that entry holds an older write of the same line and cleared when
the entry leaves. A head with a bit set is not offered to the round robin. A
write that finds its line in the table is parked until that write's B, and
each parked write keeps one bit per older parked write of its line, so only
the oldest parked write of a line goes to the table. Parked writes are always
older than the writes of their line still queued, and a released parked write
goes ahead of the queues, so the two sets of bits keep the whole order. All
of these bits are set from registers and the port inputs, and none reaches an
output. At the top level the tracker's order of transactions on a line
already keeps two writes of a line from waiting together.

The write table holds the line of every write until its B response. No read and
no second write to a line is issued while a write to it is outstanding, so a
later read of the line returns the written data. With 128 entries the table
covers 0.64 line writes per cycle at a 200-cycle memory, more than the
0.5 lines per cycle that AXI W carries.

AW runs at most six writes ahead of W. Every write sent on AW leaves a data job
in ``fb_mem_wdata``, which queues up to four jobs and reads at most four W
beats from the data buffer ahead of the W channel. A job leaves the queue when
the second beat of its line is read, so the six are two lines of read beats
and four queued jobs. Counted at the ports, AW handshakes never exceed WLAST
handshakes by more than six. With WREADY low from reset, AWREADY high, writes
waiting on both ports and the data buffer taking every W read, six AW
handshakes complete and AWVALID then stays low. The seventh write waits in its
port queue because the job queue is full. Its AW handshake comes three cycles
or more after the WLAST handshake of the oldest write. A W stall between the
two beats of a line stops AW at the same count. The half-sent line is one of
the six, so five more writes are sent on AW with no beat taken, and the next
AW again waits for the WLAST of the half-sent line. While the data buffer
refuses the W reads, jobs stay queued and AW stops after four writes.

For a read, a write is outstanding from the cycle after its port handshake
until its B response. The read hazard therefore compares the read's line with
the port queue entries and the parked writes as well as the table. A read that
hits a write with no table entry yet is parked until that write is allocated,
and then waits for the write's B like any other parked read. Every compare
starts from registers, so the unit keeps no path from an input to an output.

Snoop data replaces memory read data in a slot, whichever arrives first, so
the requester always gets the snoop data when a snoop returned data.

Data buffer
-----------

``fb_databuf`` keeps one 64-byte line per tracker and back-invalidation slot in
four single-port 64x256 macros, banked by slot bit 0 and flit index, so both
flits of a line sit in different banks. Writers are AXI R, DAT in and
``fb_atomic``, readers are DAT out, AXI W and ``fb_atomic``. AXI R and DAT in pass
through small skid buffers and are always accepted. A partial write merges by
reading the old flit, replacing the enabled bytes and writing the whole flit,
because the macros have no write mask.

LDAT in flits from the link unit are written into their slots as well, through
a queue of 8 flits, one for each LDAT in credit. On a bank AXI R goes first,
then LDAT in, then DAT in. Each LDAT in flit is reported to the tracker once
written. Link data out (snoop answers, forwards, write-backs and forwarded
write or operand data) leaves on LDAT out, whose credits the data buffer counts
itself. The back-invalidation unit has a send port of its own for its
DAT_EVICT_DATA.

The W reads of the memory interface and the reads and writes of ``fb_atomic``
are taken into request buffers, so the readies of these ports come from buffer
state and the bank arbitration starts from registers. W reads have a two-entry
buffer that takes one read per cycle, and their data returns two cycles after
the read is taken, or later when the read loses its bank. The memory interface
keeps the reads it is owed in a queue and matches the data to them in order.
The atomic read and write have a one-entry buffer each, and their data or
write lands one cycle later than a direct grant would give. A buffered request
keeps its place in the bank order, so no later access from a port of lower
priority can pass it.

The macros, the bank arbitration and the request buffers form
``fb_databuf_banks``. Every access reaches it as a slot and a flit index, and
read data comes back the cycle after the grant, so the rest of ``fb_databuf``
(credits, the merge, DAT out, slot state and arrivals) does not see the banks.

The data buffer id for a WriteUnique or an atomic is sent only after every
snoop response is in, and for an atomic only after the old line is in the slot,
so incoming bytes always land on top of the data they replace. A WriteUniquePtl
with no dirty copy on chip is written to memory with its byte strobes, without a
merge.

Cache stashing
--------------

A stash places a line in the cache of a target agent T that did not ask for it.
A write stash (WriteUniqueFull or WriteUniquePtl with ``stash`` set) offers the
written line, and StashOnceShared and StashOnceUnique offer the line as it
stands. The home offers the line to T with SNP_STASH_SHARED or
SNP_STASH_UNIQUE, T accepts or declines on RSP in, and after an accept the home
sends T the line from the slot and waits for T's CompAck. The request itself
completes as its base request would, so a decline or a drop changes no line
value. The protocol notes give every row, and this section says which unit does
what.

The offer is sent only once every other snoop of the transaction is answered,
so T never has two snoops of one transaction outstanding and holds nothing
that conflicts with its grant. A stash that leaves T as the only holder writes
UX with owner T at its first pass, and a decline takes the entry back to I in
an answer pass. A StashOnceShared on a hit adds T only in the answer pass of an
accept, because taking T out of a coarse entry after a decline would uncover
the other agents of its group.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Stash work
   * - fb_req_ingress
     - Decodes the stash fields and refuses the malformed cases (``stash`` on
       another opcode, a StashOnce without ``stash``, a target at or above
       ``NumAgents``). Records T's bit of its own copy of the stash enable mask
       in ``req_info_t.stash_enabled`` at admission.
   * - fb_tracker
     - Queues the speculative read of a StashOnce or a WriteUniquePtl stash.
       Sends the StashOnce's RSP_COMP at the first pass and holds the writer's
       RSP_COMP_DBID of a WriteUniquePtl stash until the old line is in the
       slot. Runs the offer phase: issues the offer pass when
       ``stash_after_snoops`` was set and the summary (and the old line) is in,
       at once when the first pass sent no snoop and no old line is awaited,
       keeps T's ``txn_id`` from the accept, sends T's DAT_COMP_DATA through
       ``dat_send_t`` once the line is complete, issues the answer pass and
       takes T's CompAck. The transaction completes only after T's answer and,
       after an accept, T's CompAck.
   * - fb_sf_pipe
     - Holds the first-pass rows of the three stash requests, the drop checks
       (``stash_drop``), the deferral of the offer (``stash_after_snoops``,
       set by every first pass that keeps the stash), allocation by a stash on
       a miss with the victim and replay rules of a read miss, the offer pass
       (the offer as ``stash_offer`` with ``stash_grant``, or the SA, tag-lost
       and read error drops) and the answer pass (I after a decline of a UX
       entry for T, T added to SC after an accept).
   * - fb_snoop
     - Takes the offer as a one-target job with a stash opcode, expects exactly
       one RSP_STASH_ACCEPT or RSP_STASH_DECLINE for it, and reports
       ``snp_summary_t.stash_answered`` and ``stash_accept``. An offer to a
       target that is no longer snoopable is not sent and is reported as
       answered and not accepted. Other answers to an offer, and stash answers
       to a slot with no offer, are unexpected.
   * - fb_databuf, fb_mem_if
     - Send T's grant from the slot on DAT out. Skip the memory write of an
       accepted write stash and write a declined one as the plain write (a
       merged WriteUniquePtl line with every strobe set). Dirty snoop data is
       written as for any snoop.
   * - fb_atomic
     - Clears every monitor on the line for a write stash, and every monitor
       but T's for a StashOnceUnique or a StashOnceShared miss, at the first
       pass.
   * - fb_cfg
     - Shadow and active stash enable mask (CFG_STASH_ENABLE0/1,
       ACT_STASH_ENABLE0/1), committed with the rest of the configuration, and
       PERF18 to PERF21.

Between the units the records carry the stash as follows. ``req_info_t`` holds
``stash``, ``stash_tgt`` and ``stash_enabled``. ``pipe_result_t`` holds
``stash_offer``, ``stash_after_snoops``, ``stash_drop`` and ``stash_grant``.
``snp_summary_t`` holds ``stash_answered`` and ``stash_accept``.

The drop checks at the first pass use the active configuration at P4 for T's
online bit and the recorded ``stash_enabled`` bit. A first pass after the
commit that takes T offline therefore drops the stash, and one before it holds
its way busy, so the offline sweep leaves the way pending as for any
transaction and T stays snoopable until the stash completes. The internal
decline of ``fb_snoop`` covers a target that becomes unsnoopable anyway. We know
of no port sequence that reaches it, so only a unit test can show it.

An uncorrectable body error during a stash follows the busy-SA rule. The
transaction keeps what its first pass decided, an offer pass that finds SA
drops the stash, and the broadcast after completion collects T's copy,
including the M line of an accepted write stash whose memory write was skipped.

Cost. An offer costs one SNP flit and one RSP in answer. An accepted stash holds
its tracker entry and slot for two more fabric round trips than its base
request (offer to accept, and grant to CompAck), and a StashOnce that misses
also waits for its memory read before the grant can go. A WriteUniquePtl stash
with no dirty copy on chip waits for the memory read before its
RSP_COMP_DBID. The class reservations of an I/O agent that stashes must allow
for this longer hold. A write stash whose first pass found a dirty owner also
holds its RSP_COMP_DBID until T has answered, and after an accept until both W
beats of the memory write of the snoop data are accepted, because the slot
merges the write data over the snoop data in place and the dirty line must leave
the slot first. The RSP_COMP_DBID of every other write stash and the RSP_COMP of a
StashOnce are not delayed by the offer. Every kept stash also makes an offer
pass after its first pass, one more trip through the tracker's issue port and
the pipe before the offer, so a WriteUniqueFull stash that misses sends its
offer 16 cycles after its REQ flit instead of 8. The stream of write stashes in
``top_stash_stream`` held each tracker entry 163 cycles on average (161 while
the offer of a miss left at the first pass), and StashOnceShared misses 173
cycles (README, Measured results).

Forwarding to a remote socket's home node
-----------------------------------------

The slice holds the proxy. The link unit sits in ``fb_home_slice``, and the
tracker, the SF pipes, the data buffer, the back-invalidation unit and the
configuration block each do their part of forwarding, as the table at the end
of this section gives. A remote line is served link first, its socket state is
kept in the SF entry with SCU, link snoops pass transactions by the passing
rule, and the socket's write-backs leave from transactions and from
back-invalidations. Forwarded requests, the stash drops of remote lines, the
link enable with its lock and the gateway reserve are built too. The remaining
gaps are listed in the README under Known issues.

In a two-socket server each socket is the home of its own part of the address
space, and agents still send every request to the slice that the line hashes
to. A slice therefore also sees requests for remote lines, whose home is the
slice of the same index in the other socket. It forwards their work over a
link port to that slice, the remote home. The protocol notes give every row
and message. This section says how the work is split.

Role of the proxy. For a remote line the slice is its socket's proxy. Toward
its agents it stays the home. It keeps the line's SF entry, orders the line's
requests in its chain and serves from its agents whatever the socket's
permission allows. Toward the remote home it is one caching agent, named there
by the link agent id, and it keeps the agent rules as one cache holding the
union of its agents' copies. Its state there, the socket state, is I, S or
unique. SD and UX entries imply unique, and an SC entry of a unique socket is
written with the spare state encoding SCU, so the body codeword does not
change. The other socket's requests for our local lines come from the gateway
agent, an agent id of this slice set in the link configuration.

Link port. One port of credited channels mirrors the agent side: LREQ out,
LSNP in, LRSP out and in, and LDAT out and in. The flits are the agent-side
flit types, passed as the same type parameters. The slice sinks LRSP in and
LDAT in without condition, because each names a slot that waits for it. It
also sinks LSNP without condition into a queue of 112 entries (Small 64),
because the remote home, running the same build, has at most one snoop to the
gateway outstanding per tracker and back-invalidation entry. A full link
therefore never blocks the remote home's SNP output, which its own agents
share.

Link first. A transaction of a remote line that needs anything from the link
sends its link request from the lookup that finds this out and does nothing
else there, apart from keeping the way it hit busy so that no victim choice or
drain takes the entry meanwhile. When the answer is in, its first pass runs the
row of a local line on the entry as it then stands, with the link data in the
slot and the socket state taken from the grant, and the requester's grant is
capped by its own row (S for ReadExcl, S or E for ReadShared). A row that takes
data from the home sends a ReadOnce in the same way, before it decides, so no
link read ever leaves after a decision. A transaction that needs nothing from
the link runs as for a local line.

Memory operations of a remote line. The remote home stands where memory
stands. A memory read becomes a ReadOnce, never speculative because the link
has no cancel, or the socket's ReadShared, ReadUnique or Upgrade when the
permission is missing. A memory write becomes a WriteClean while the socket
keeps the line. When the last local holder leaves, the socket evicts with
EvictClean, or EvictDirty with the collected line. WriteUniqueFull,
WriteUniquePtl, Atomic and CleanInvalid take the line out of the socket and
are then executed at the remote home, with the DBID flow and the atomic result
passed back. CleanShared runs its local part and is then forwarded. Stashes of
remote lines are dropped. WriteClean is a new request of the protocol, which
the home also serves for its own agents (M to E, O to S).

Link snoops. A snoop from the LSNP queue takes one of four tracker entries
reserved for link snoops, with its slot. It looks up the SF, snoops the local
holders as the protocol notes give for the socket state, answers on LRSP out
or LDAT out, and updates the entry and the socket state in a completion pass.
The proxy has no data store, so a link forward is made only from dirty data
that a local snoop put in the slot. Otherwise the answer carries no forward
and the remote home supplies the line from its memory, which is current in
that case. Every local monitor on the line is cleared when the socket state
goes to I.

Ordering and passing rule. A link snoop waits behind the transaction of its
line, whose local parts never wait for the link. It passes the transaction
only while that transaction waits for a link answer with nothing decided, or
when only its own link requests are left (WriteClean, eviction, a forwarded
request), whose dirty line in the slot then answers the snoop as an eviction
buffer would. A passed transaction has decided nothing, or has finished with
its local agents, so no snoop reaches a requester between its decision and
its grant.

Progress and the gateway's reserved entries. Link snoops depend only on the
local agents and on the remote home, which sink what the slice sends them. At
the home, the gateway's requests have tracker entries reserved for them that
transactions of remote lines never take. A transaction for the other socket
never waits for this socket's link, while a transaction of a remote line waits
for the other home, so without the reserve two linked slices full of remote
transactions would wait for each other. One reserved entry takes only the
gateway's write-backs, so a socket eviction is always admitted at the remote
home. A retried link request waits in its tracker or back-invalidation entry
for a credit grant of its class and is resent. A grant goes to the lowest
retried entry of the class, and a class-0 grant goes to the back-invalidation
unit while one of its entries waits for one. Evictions queued behind a miss
that waits for a way or a back-invalidation entry are answered at once, and a
transaction waiting for a link answer gives up its way when a passing link
snoop empties the entry, so a socket eviction never waits for a way or a
back-invalidation entry of either slice (protocol notes, Progress).

Configuration. The address map has eight ranges (base, size, enable), and a
line in an enabled range is remote. The map, the link agent id, the gateway id,
the gateway reserve and the link enable are shadow configuration, committed
with the rest. They can change only while the link is disabled. A commit that
enables the link locks them until reset, because moving a line's home between
sockets needs the caches flushed first.

Errors and reset. A request for a remote line while the link is disabled gets
an error response and is logged. An error response from the remote home gives
the local requester an error response, and data flagged with an error is
passed on flagged. An unexpected or malformed link message is logged and
dropped like one from an agent, except that a link snoop is always answered.
Two linked slices are reset together, because each holds the other's snoops,
grants and CompAcks, and their link ports take nothing and return no credit
until both have initialized.

Timing. The map decode compares the line with the eight ranges in the
admission cycle and is registered with the admitted request. The socket
permission check is made at P3 from the entry and registered, like the P3
view of a stash case, and the P4 rows choose between the memory and the link
form of their action with one final multiplexer. The 8-cycle latency target
(Budgets) applies to a remote line with the LREQ flit at the port in place of
the AR. Remote lines never reach AXI.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Forwarding work
   * - fb_link
     - The six link channels and their credits, the LSNP queue, link answers by
       slot, own answers to stray snoops, the request ports of the tracker and
       of the back-invalidation unit taken in turns, the ready handshake after
       reset.
   * - fb_req_ingress
     - Map decode into ``req_info_t.remote`` while the link is enabled, the
       disabled-link refusal, the LINK_MAP refusal of a gateway request for a
       remote line, the gateway reserve and the four link-snoop entries in the
       admission limits, the count of the gateway's entries and grants, and
       REQ credits for the entries open to requests.
   * - fb_tracker
     - Link requests from one register per cycle (``fb_trk_link``), link-snoop
       admission and ordering (``fb_trk_lsnp``), the passing rule, the lookup
       again with ``link_answered``, link CompAck after the local CompAck,
       socket write-backs, forwarded requests with their answers passed
       through, and link snoop answers. The link-snoop fields and the
       admission marks sit in every entry.
   * - fb_sf_pipe
     - Socket state with SCU, the socket view at P3 (``fb_sf_link_view``), the
       link-first request, the pass after the answer, socket eviction, link
       forward and link-snoop rows at P4 (``fb_sf_link``), the stash drop of
       a remote line, the home rows of WriteClean.
   * - fb_snoop
     - Local snoops of link-snoop transactions.
   * - fb_databuf
     - LDAT in written into slots with its order check and arrivals to the
       tracker, LDAT out with its credits, forwards to remote requesters, the
       result of a forwarded atomic sent to the requester from the slot.
   * - fb_backinv
     - Map decode per request, socket eviction of a remote line after its
       snoops, with retry and resend, and its eviction data on LDAT out.
   * - fb_atomic
     - Monitors cleared when a socket state goes to I.
   * - fb_cfg
     - Map, ids, gateway reserve, the link enable and its lock, REJECT_LINK,
       the three link error reporters as source 8, PERF22 to PERF30.

Link unit
~~~~~~~~~

``fb_link`` (``rtl/fb_link.sv`` and the queue ``rtl/fb_link_snq.sv``) is
instantiated in ``fb_home_slice`` and keeps its own unit bench
(``dv/unit/link``). Its slice side is kept thin and works by slot, the proxy's
slot being the ``txn_id`` of every link request and of every answer to it. It
has two request ports, one for the tracker and one for the back-invalidation
unit, which take turns while both wait. In ``fb_home_slice`` its response and
retry outputs are split by slot, slots below the tracker entries to the
tracker and the rest to the back-invalidation unit, and each of the two sets
its own bits of ``expect_i``. LDAT in flits go to the data buffer, which
writes them into their slots.

The unit registers every link input as it arrives and checks it in the next
cycle. A flit without a credit is dropped at the port. LRSP in and LDAT in
flits then go to the slice by slot, or become retry and grant events, or are
dropped. LSNP flits are written into the snoop queue, apart from the ones the
unit answers itself. Every flit to the slice and every flit on the link leaves
a register, and no input reaches an output without one.

* Credits. The input credits are returned only after ``link_ready_o``,
  ``link_ready_i`` and the link enable have all been seen high, and from then
  on the link stays open until reset. At that point the unit owes 112
  (Small 64) LSNP credits and 8 each on LRSP in and LDAT in, and returns one per cycle
  per channel. An LRSP in credit comes back for every flit taken, and an LSNP
  credit when its snoop leaves the queue toward the slice or its own answer
  leaves on LRSP out. An LDAT in credit comes back at once for a dropped flit,
  and for a passed flit only when the data buffer has taken it out of its queue
  (``dat_free_i``). AXI R is never held back and goes first on the data
  buffer's banks, so LDAT in flits can wait there for some cycles. A credit
  returned for every flit taken would let the remote home send more flits than
  the data buffer's LDAT queue of 8 holds. Output credits are counted from the
  first cycle after reset, up to ``OutCreditMax``.
* Snoop queue. The queue is two single-port RAM banks behind ``fb_ram_sp``,
  even entries in one and odd entries in the other, each a 256x128 macro of
  which 56 rows (Small 32) and the low 73 (69) bits are used. A write never
  waits. A read that meets a write on its bank waits one cycle, after which the
  two pointers sit on different banks until the queue runs empty, so the queue
  takes and gives one snoop per cycle. Reads run ahead into a three-entry
  output buffer that covers the RAM latency. A snoop at the port is offered to
  the slice 4 cycles later when the queue is empty (``link_stash_decline`` of
  ``make test``). ``make formal`` proves on the queue alone, at 6 and 8
  entries, that every snoop leaves exactly once and in order, and that the
  queue never holds a snoop for more than 2 cycles without offering one.
* Own answers. SNP_STASH_SHARED and SNP_STASH_UNIQUE are declined with
  RSP_STASH_DECLINE. A snoop whose ``tgt`` is not the link agent id, whose
  opcode is above 8 or whose ``slot`` is 112 (Small 64) or more is answered
  RSP_SNP_RESP with state I, and a stash offer among them is declined instead,
  because the remote home takes only a stash answer for an offer. Each is
  logged as LINK_UNEXPECTED and goes into a flop FIFO of 112 (64) entries, one
  for every LSNP credit, so it never waits for the snoop queue and never
  overflows. The answer is on LRSP out 3 cycles after the snoop when an LRSP
  out credit is held (``link_stash_decline``). Its LSNP credit is withheld
  until then.
* LREQ out. The tracker's and the back-invalidation unit's requests take turns
  while both wait. ``req_ready_o`` and ``bi_req_ready_o`` depend only on the
  LREQ credit count, the turn and the other port's valid.
* Flit order. The data buffer checks that the two flits of a line arrive on
  LDAT in in order. A repeated flit, or flit 1 without flit 0, is dropped
  before it is written and logged as LINK_UNEXPECTED through the link unit's
  error source, and its credit comes back as for any flit taken out of the
  queue.
* LRSP out. The slice's answers and the own answers share LRSP out and take
  turns while both wait. ``answer_ready_o`` and ``data_ready_o`` depend only on
  registers (a credit held and the turn).
* Answers by slot. A response or data flit is passed on only when its ``tgt``
  is the link agent id, its ``txn_id`` is a slot below 112 (64) whose bit in
  ``expect_i`` is set, and its opcode is one the remote home sends to a
  requester (RSP_COMP, RSP_COMP_DBID, RSP_RETRY_ACK, DAT_COMP_DATA,
  DAT_ATOMIC_RESULT). RSP_CREDIT_GRANT names no slot and needs only the
  ``tgt``. Anything else is dropped and logged as LINK_UNEXPECTED. A passed
  response or data flit with ``err`` set is logged as LINK_ERR_RESP. A passed
  response reaches the slice 2 cycles after it is at the port
  (``link_unexpected_slot``).
* Errors. The unit is error source 8 and reports one event a cycle, with the
  further events of that cycle in ``extra``. Overruns come first, then own
  answers, then responses and data. Every link event sets ``irq``.
* Counters. ``perf_o`` pulses once per event for PERF22 to PERF28. The request
  counters take a request sent with ``allow_retry`` set, so a resend shows only
  as the retry before it. PERF27 counts the retries passed to the slice, and
  PERF28 every LSNP flit taken with a credit. ``reads_open_o`` is the number of link reads open in
  the cycle, for the configuration block to add into PERF29 every cycle. A
  ReadShared, ReadUnique or ReadOnce is open from its last LREQ flit to its
  second data flit, or to the retry or completion that ends it, so the sum is
  the latency of the reads in cycles (``link_requests`` of ``make test``).

Parameters: the four flit types, ``SnoopQueueEntries`` (default ``NumSlots``)
and ``SnoopQueueMacro`` (default set, clear for the wrapper's flop form). The link port is the twelve ports and the ready
pair of the interface notes (Link port), with the flit types as type
parameters, and is not repeated here. Widths are for the Large build, with the
Small build in parentheses.

.. list-table::
   :header-rows: 1
   :widths: 26 8 14 52

   * - Port
     - Dir
     - Width
     - Function
   * - ``link_cfg_i``
     - in
     - ``link_cfg_t``
     - Active link configuration. The enable and the link agent id are used
       and registered in the unit.
   * - ``init_done_i``
     - in
     - 1
     - SF initialization done. ``link_ready_o`` is set one cycle later and
       stays set until reset.
   * - ``req_valid_i``, ``req_ready_o``
     - in, out
     - 1 each
     - Link request from the slice. Ready while an LREQ credit is held.
   * - ``req_i``
     - in
     - 80 (78)
     - The request. ``src``, ``txn_id``, ``stash`` and ``stash_tgt`` are
       replaced, by the link agent id, the slot and zero.
   * - ``req_slot_i``
     - in
     - 7
     - Slot of the request, a tracker slot.
   * - ``bi_req_valid_i``, ``bi_req_ready_o``
     - in, out
     - 1 each
     - Link request from the back-invalidation unit (socket eviction or
       WriteClean). Ready while an LREQ credit is held and it is this port's
       turn or the tracker's port is idle.
   * - ``bi_req_i``
     - in
     - 80 (78)
     - The request, with the same fields replaced as on ``req_i``.
   * - ``bi_req_slot_i``
     - in
     - 7
     - Slot of the request, a back-invalidation slot (96 to 111, Small 48 to
       63).
   * - ``expect_i``
     - in
     - 112 (64)
     - Slots that wait for a link answer, the tracker's bits below the
       back-invalidation unit's. A slot's bit must stay set until its last
       response or data flit has been passed on.
   * - ``rsp_valid_o``, ``rsp_slot_o``, ``rsp_o``
     - out
     - 1, 7, 40 (36)
     - RSP_COMP or RSP_COMP_DBID for a slot, with the whole flit. Taken
       without condition.
   * - ``dat_valid_o``, ``dat_slot_o``, ``dat_o``
     - out
     - 1, 7, 326 (322)
     - DAT_COMP_DATA or DAT_ATOMIC_RESULT flit for a slot, to the data
       buffer's LDAT in queue. Taken without condition.
   * - ``dat_free_i``
     - in
     - 1
     - A flit passed on ``dat_o`` has left the data buffer's queue, written or
       dropped. Its LDAT in credit is returned.
   * - ``retry_valid_o``, ``retry_slot_o``, ``retry_class_o``
     - out
     - 1, 7, 2
     - RSP_RETRY_ACK for a slot, with its class. The slot's entry resends
       with ``allow_retry`` clear after a grant of the class.
   * - ``grant_valid_o``, ``grant_class_o``
     - out
     - 1, 2
     - RSP_CREDIT_GRANT of a class.
   * - ``snp_valid_o``, ``snp_ready_i``, ``snp_o``
     - out, in, out
     - 1, 1, 73 (69)
     - Head of the snoop queue, toward the link-snoop admission.
   * - ``answer_valid_i``, ``answer_ready_o``, ``answer_i``
     - in, out, in
     - 1, 1, 40 (36)
     - Snoop answer or CompAck for LRSP out. ``src`` is replaced by the link
       agent id.
   * - ``data_valid_i``, ``data_ready_o``, ``data_i``
     - in, out, in
     - 1, 1, 326 (322)
     - Data flit for LDAT out. ``src`` is replaced by the link agent id.
   * - ``err_o``
     - out
     - ``err_event_t``
     - Link events for the error log, source 8.
   * - ``perf_o``
     - out
     - 7
     - Pulses for PERF22 to PERF28, bit 0 for PERF22.
   * - ``reads_open_o``
     - out
     - 7
     - Link reads open in the cycle, summed into PERF29.

The unit constraints give ``fb_link`` no budgets of its own, so every port,
the link port included, takes the default border budget of 55 percent of the
period. Under that budget ``make synth-unit-fb_link`` met 2.6 ns with +132 ps
in the Large build (8,785 cells, area 4,194 um2 with the two macros) and
+173 ps in the Small build (6,884 cells, 3,907 um2), with no path through the
unit without a register. These figures are from before the second request
port and the LDAT in credit rule, and were not taken again for these notes.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Action
   * - Request from an offline agent, malformed request
     - RSP_COMP with err set, no state change, logged.
   * - Flit without a credit, unexpected response or data
     - Dropped, logged, interrupt.
   * - Correctable directory error in a live way
     - Corrected in place at P5, counted, location logged.
   * - Any error in a way that is not live
     - Ignored.
   * - Uncorrectable body error
     - Entry goes to a broadcast back-invalidation (SA), logged, interrupt. On
       a busy way the entry is written SA and the broadcast follows when the
       transaction completes.
   * - Uncorrectable tag error
     - Way invalidated, set marked tag-lost until reset, logged as fatal with
       set and way, interrupt. From the next cycle on, a commit that takes an
       agent offline is rejected.
   * - Agent offline operation completes while a set is tag-lost
     - Completes, STATUS.OFFLINE_TAG_LOST, logged as fatal with the agent's
       id, interrupt. The agent stays snoopable and its evictions are taken.
   * - AXI read error
     - Data delivered with err set, logged.
   * - AXI write error
     - Logged, interrupt.

Reset and initialization
------------------------

Reset clears all control state. After reset every entry of every enabled way is
written invalid and the PLRU state cleared, all banks in parallel, in 256 cycles.
The last write reaches its macros from the pin registers one cycle later, and
only then do the pipes open.
Input credits are returned only after that. APB works from the first cycle
after reset.

Budgets
-------

These are calculations. The targets are measured by the top-level tests
``top_latency`` and ``top_stream`` of ``make test``, and by a way-disable test
that does not exist yet.

Latency from the REQ flit at the port (cycle 0) to the first SNP flit or AR at
the port, target at most 8 cycles:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - 0
     - REQ flit at the port, decoded into the head register of the ingress.
   * - 1
     - Admission from the decoded head register, tracker write, hazard compare.
       P0 of the admitted lookup, macro pin registers loaded.
   * - 2
     - PA, macro address. Clear verdict from the tracker. Speculative read sent
       to the memory interface, AR valid at the port in cycle 4.
   * - 3 to 6
     - P1 to P4.
   * - 7
     - Snoop generation, first target registered.
   * - 8
     - SNP flit at the port.

There is no spare cycle on the snoop path.

Streaming read misses from 64 agents against a 120-cycle memory, target 0.45
lines per cycle. REQ in then carries about 0.9 flits per cycle (reads and
evictions), each pipe about 0.45 operations per cycle, and AXI R and DAT out
about 0.9 beats per cycle. About 70 of the 96 tracker entries are busy (about
140 cycles per read and 10 per eviction). REQ in, AXI R and DAT out must run at
full rate with no bubble per line. Each operation writes its bank from P5, so a
P0 issue is held one cycle when it meets a P5 write to the same bank, and an
admitted lookup that meets one goes to the issue port and loses three cycles. With four
banks per pipe and 0.45 operations per cycle this holds roughly one issue in
nine for a cycle, which the pipe absorbs.

Way disable under random traffic, target 6,000 cycles with at least 70 percent
of the undisturbed throughput. One sweep per pipe covers 1,024 sets, about
3,100 cycles of slots at the default share of one slot in three. A drained way
holds 1,024 to 2,048 valid entries, perhaps half of them dirty, so the drain
needs 0.09 to 0.17 line writes per cycle on top of about 0.2 for live traffic,
within the 0.5 lines per cycle of AXI W. A back-invalidation entry lives for one
snoop round trip plus its two W beats, so 16 entries give about 0.5 per cycle.
Moved entries cost one pipe slot each and no snoop. Only entries of full sets
are back-invalidated, and each of those costs one RSP in answer per holder (up to
64 for a coarse or SA entry). Under saturating traffic RSP in carries about one
flit per cycle for the traffic alone, so a drain that back-invalidated every entry
missed its target, and the move is what keeps the drain inside it.

Macros in the Large build: 128 fakeram 256x128 and 8 fakeram 256x32 for the SF,
and 4 fakeram 64x256 for the data buffer, about 0.19 mm2 in all.
