Register map
------------

Every register is 32 bits wide at a word-aligned offset. Bits not listed read
as 0 and ignore writes. An access to an offset not listed here, or to an offset
that is not word aligned, completes with ``pslverr_o`` and has no effect. A
write to a register marked RO also completes with ``pslverr_o`` and has no
effect. Writes to RW registers honour ``pstrb_i``. The C header
``include/fb_home_slice_regs.h`` holds the same offsets, shifts and masks.

Access types:

* RO: read only.
* RW: read and write.
* WO: write only, reads as 0.
* W1C: writing 1 to a bit clears it, writing 0 has no effect.
* WC: any write clears the register.

.. list-table::
   :header-rows: 1
   :widths: 10 24 8 16 42

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x46420004
     - Block id 0x4642 in [31:16], register map version 4 in [15:0].
   * - 0x004
     - BUILD
     - RO
     - build
     - Sizes of the build, see below.
   * - 0x010
     - CFG_WAY_ENABLE
     - RW
     - all ways
     - Shadow way enables, one bit per SF way ([15:0], Small [7:0]).
   * - 0x014
     - CFG_AGENT_ONLINE0
     - RW
     - all agents
     - Shadow online bits of agents 0 to 31 (Small [15:0] only).
   * - 0x018
     - CFG_AGENT_ONLINE1
     - RW
     - all agents
     - Shadow online bits of agents 32 to 63 (Small reads 0).
   * - 0x01C
     - CFG_CONTROL
     - RW
     - 0x00000321
     - Shadow speculation, migratory and sweep fields, see below.
   * - 0x020
     - CFG_RESERVE
     - RW
     - 0
     - Shadow tracker reservations of the four QoS classes, see below.
   * - 0x024
     - CFG_STASH_ENABLE0
     - RW
     - all agents
     - Shadow stash enable bits of agents 0 to 31 (Small [15:0] only).
   * - 0x028
     - CFG_STASH_ENABLE1
     - RW
     - all agents
     - Shadow stash enable bits of agents 32 to 63 (Small reads 0).
   * - 0x030
     - COMMIT
     - WO
     - 0
     - Writing 1 to bit 0 commits the shadow configuration.
   * - 0x034
     - STATUS
     - RO
     - 0x00000001
     - Commit state, see below.
   * - 0x040
     - ACT_WAY_ENABLE
     - RO
     - all ways
     - Way enables of the last accepted commit.
   * - 0x044
     - ACT_AGENT_ONLINE0
     - RO
     - all agents
     - Active online bits of agents 0 to 31.
   * - 0x048
     - ACT_AGENT_ONLINE1
     - RO
     - all agents
     - Active online bits of agents 32 to 63.
   * - 0x04C
     - ACT_CONTROL
     - RO
     - 0x00000321
     - Active copy of CFG_CONTROL.
   * - 0x050
     - ACT_RESERVE
     - RO
     - 0
     - Active copy of CFG_RESERVE.
   * - 0x054
     - WAY_STATE
     - RO
     - all ways
     - Live ways in [15:0], allocatable ways in [31:16].
   * - 0x058
     - WAY_DRAINED
     - RO
     - 0
     - Drained ways, the same bits as ``way_drained_o``.
   * - 0x05C
     - INIT
     - RO
     - 0
     - Bit 0 is set once SF initialization after reset is done.
   * - 0x060
     - ACT_STASH_ENABLE0
     - RO
     - all agents
     - Active stash enable bits of agents 0 to 31.
   * - 0x064
     - ACT_STASH_ENABLE1
     - RO
     - all agents
     - Active stash enable bits of agents 32 to 63.
   * - 0x080
     - ERR_STATUS
     - W1C
     - 0
     - First logged error and the overflow count, see below.
   * - 0x084
     - ERR_LINE0
     - RO
     - 0
     - Line address bits [31:0] of the logged error.
   * - 0x088
     - ERR_LINE1
     - RO
     - 0
     - Line address bits [41:32] of the logged error, in [9:0].
   * - 0x08C
     - ERR_LOCATION
     - RO
     - 0
     - SF set in [10:0] and way in [19:16] (Small [18:16]) of the logged
       error.
   * - 0x090
     - ECC_CORRECTED
     - WC
     - 0
     - Number of corrected directory ways, saturating at 0xFFFFFFFF. Ways
       corrected in the cycle of a write start the new count.
   * - 0x0A0
     - IRQ_STATUS
     - W1C
     - 0
     - Interrupt causes, see below.
   * - 0x0A4
     - IRQ_ENABLE
     - RW
     - 0
     - Enables of the IRQ_STATUS bits, same layout.
   * - 0x0C0
     - CFG_LINK
     - RW
     - 0x04000000
     - Shadow link enable, link agent id, gateway id and gateway reserve, see
       below.
   * - 0x0C4
     - ACT_LINK
     - RO
     - 0x04000000
     - Active copy of CFG_LINK.
   * - 0x0C8
     - LINK_STATUS
     - RO
     - 0
     - Link lock and ready bits, see below.
   * - 0x100 to 0x178
     - PERF0 to PERF30
     - WC
     - 0
     - Performance counters, see below.
   * - 0x200 + 8n
     - CFG_MAP_BASEn, n = 0 to 7
     - RW
     - 0
     - Base of address range n, see below.
   * - 0x204 + 8n
     - CFG_MAP_SIZEn, n = 0 to 7
     - RW
     - 0
     - Size and enable of address range n, see below.

Configuration fields
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Register
     - Bits
     - Field
   * - BUILD
     - [7:0]
     - Number of agents (64, Small 16).
   * -
     - [15:8]
     - Number of SF ways (16, Small 8).
   * -
     - [23:16]
     - Tracker entries (96, Small 48).
   * -
     - [24]
     - 1 in the Small build.
   * - CFG_CONTROL
     - [0]
     - Speculative memory reads enabled (reset 1).
   * -
     - [1]
     - Migratory mode enabled (reset 0).
   * -
     - [5:4]
     - Migratory threshold, 1 to 3 (reset 2).
   * -
     - [11:8]
     - Sweep share: one sweep slot in every N pipe cycles while lookups wait
       (reset 3). 0 acts as 1.
   * - CFG_RESERVE
     - [6:0], [14:8], [22:16], [30:24]
     - Tracker entries reserved for QoS classes 0, 1, 2 and 3.
   * - CFG_STASH_ENABLE0, CFG_STASH_ENABLE1
     - one bit per agent
     - Agent n may be offered a stash while bit n is set (reset 1). A clear bit
       makes every stash to the agent admitted under it a drop.
   * - CFG_LINK
     - [0]
     - ENABLE. Remote lines are forwarded on the link port (reset 0).
   * -
     - [13:8] (Small [11:8])
     - LINK_AGENT_ID, the agent id of this slice at the remote home.
   * -
     - [21:16] (Small [19:16])
     - GATEWAY_ID, the agent whose requests come from the remote home.
   * -
     - [28:24]
     - GW_RESERVE, tracker entries reserved for the gateway's requests, 2 to
       16 while the link is enabled (reset 4). One of them takes only the
       gateway's write-backs.
   * - CFG_MAP_BASEn
     - [27:0]
     - Base of range n, address bits [47:20] (1 MiB units).
   * - CFG_MAP_SIZEn
     - [27:0]
     - Size of range n in MiB.
   * -
     - [31]
     - Range n enabled.

In the Small build the agent masks have 16 bits. Bits [31:16] of
CFG_AGENT_ONLINE0, CFG_STASH_ENABLE0 and their active copies read 0 and ignore
writes, and CFG_AGENT_ONLINE1, CFG_STASH_ENABLE1 and their active copies read 0
and ignore writes without an error.

Commit
~~~~~~

Software writes the shadow registers and then writes 1 to COMMIT. The shadow
registers can be written at any time, and the slice uses only the active copy.
A commit is rejected, and changes nothing, when:

* another commit is still in flight (STATUS.BUSY),
* CFG_WAY_ENABLE is 0,
* the four class reservations add up to more than the tracker entries, where
  the four link-snoop entries and GW_RESERVE count too if CFG_LINK.ENABLE is
  set,
* the migratory threshold is 0,
* it takes an agent offline while a set is tag-lost,
* CFG_LINK.ENABLE is set and GW_RESERVE is below 2 or above 16, or an enabled
  map range has size 0.

A commit takes an agent offline when the agent's bit is set in ACT_AGENT_ONLINE
and clear in CFG_AGENT_ONLINE. For this check a set is tag-lost from the cycle
after its ECC_TAG_UNCORR event reaches the configuration block until reset. That
is the cycle in which the event sets IRQ_STATUS.ERROR, and the cycle in which it
is logged if the error log is free. Other commits, those that bring agents
online included, are not affected. After a tag loss an agent can therefore be
taken offline only after a reset.

An accepted commit copies the whole shadow configuration into the active copy,
which the units see from the next cycle. The migratory fields, the
reservations, the speculation enable, the sweep share and the stash enables
take effect at once. A raised class reservation then opens to its class only as
far as free entries back it (Address map and link), and the commit stays in
flight until they do (STATUS.RESERVE_PENDING). A stash enable bit acts when a
stash is admitted, from the second cycle after the commit on, and a stash
already admitted keeps the bit it saw. The stash enables are never a reason to
reject a commit, and a bit may be set for an agent that is offline. Each way
and agent change then proceeds as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Change
     - Sequence
   * - Way disable
     - The way leaves the allocatable set at once and stays live (it still
       hits). A drain sweep removes its entries. When the sweep and its
       back-invalidations are done, the way stops being live and its
       WAY_DRAINED bit is set.
   * - Way enable
     - The WAY_DRAINED bit is cleared at once. Once ``way_power_good_i`` of the
       way is high, an initialization sweep writes the way invalid in every
       set. When that sweep is done, the way is live and allocatable.
   * - Agent offline
     - The agent leaves the active online set at once, so its new requests
       other than evictions get an error response. It stays snoopable and may
       still evict. Once the agent has no transaction in flight, an offline
       sweep removes it from every entry. When that sweep is done, the agent
       is no longer snoopable and its evictions are refused too.
   * - Agent offline, tag lost in flight
     - An ECC_TAG_UNCORR event can reach the configuration block while the
       operation is in flight, from the cycle of the commit write to the cycle
       in which the operation completes, both included. The sweep then cannot
       show the agent empty. The operation still completes and STATUS.DONE is
       set as usual. STATUS.OFFLINE_TAG_LOST is set as well, an OFFLINE_TAG_LOST
       event is reported for each agent of the sweep, lowest id first, one a
       cycle, and the ERROR interrupt is raised. The agent stays snoopable and
       its evictions are still accepted until it is brought online again or
       the slice is reset. Its other requests are refused as offline.
   * - Agent online
     - At once, the agent is online and snoopable.

Sweeps start only after SF initialization is done and while no other sweep
runs. Changes that are ready at the same time share one sweep. Note that a way
enable stays in flight until its power-good input is high, and no later commit
is accepted meanwhile.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - STATUS field
     - Bits
     - Meaning
   * - IDLE
     - [0]
     - No commit in flight.
   * - BUSY
     - [1]
     - A commit is in flight.
   * - DONE
     - [2]
     - The last accepted commit has finished. Cleared when a commit with a way
       or agent-offline change, or with a raised class reservation, is
       accepted.
   * - REJECTED
     - [3]
     - The last commit write was rejected. Cleared by the next accepted commit.
   * - WAY_PENDING
     - [4]
     - A way disable or enable is in progress.
   * - AGENT_PENDING
     - [5]
     - An agent offline change is in progress.
   * - MIGRATORY_PENDING
     - [6]
     - A migratory change is being applied (one cycle after the commit).
   * - RESERVE_PENDING
     - [7]
     - A raised class reservation waits for free entries to back it. Set by
       an accepted commit that raises a class reservation, or that enables the
       link while a class reservation is non-zero, and cleared once free
       entries back every class reservation. With the entries free it clears
       in the fifth cycle after the commit write, one cycle later for each
       further class raised. A commit that only lowers reservations does not
       set it.
   * - REJECT_CAUSE
     - [11:8]
     - Causes of the last rejection: [8] busy, [9] no way enabled,
       [10] reservations too large (link entries included while the link is
       enabled), [11] threshold 0.
   * - OFFLINE_TAG_LOST
     - [12]
     - An agent offline operation of the last accepted commit finished while a
       set was tag-lost. The agent is not shown empty and stays snoopable.
       Cleared by the next accepted commit.
   * - REJECT_TAG_LOST
     - [13]
     - The last commit write was rejected because it takes an agent offline
       while a set is tag-lost. Written with REJECT_CAUSE by every rejected
       commit, so it can be set together with any cause. Cleared by the next
       accepted commit.
   * - REJECT_LINK
     - [14]
     - The last commit write was rejected because it enables the link with
       GW_RESERVE below 2 or above 16, or with an enabled map range of size 0.
       Written and cleared like REJECT_TAG_LOST.

Address map and link
~~~~~~~~~~~~~~~~~~~~

The address map tells local lines from remote lines, whose home is the slice of
the same index in the other socket. Range n holds a line when its enable bit is
set and address bits [47:20] of the line are at or above CFG_MAP_BASEn and below
CFG_MAP_BASEn plus the size. Ranges may overlap, and a line is remote when any
range holds it. An enabled range of size 0 holds nothing. A range whose end lies
past the top of the address space holds every line from its base up.

The map registers are shadow registers like the others and are committed with
the rest of the shadow configuration, but the map has no active copy that
software can read. A read of CFG_MAP_BASEn or CFG_MAP_SIZEn always returns the
value last written, before and after a commit, so software that changes the
map after a commit must keep its own copy of the committed map. A rejected
commit leaves the committed map as it was. The committed map acts on requests
admitted from the second cycle after the commit on, as the agent online bits
do, and a request already admitted keeps the decode it saw.

While CFG_LINK.ENABLE is clear in the active copy, every request for a remote
line is refused, whatever its opcode, evictions included. The request gets
RSP_COMP with ``err`` set, takes no tracker entry and changes nothing. A
request refused for more than one reason is logged with the first of
REQ_MALFORMED, REQ_OFFLINE and LINK_DISABLED. A resend (``allow_retry`` clear)
for a remote line uses up its credit grant, as the resend of an offline agent
does, and a resend without a grant is malformed. The refusal is logged as
LINK_DISABLED from source 8, the link unit, with the agent, the line and its
set, and it sets IRQ_STATUS.ERROR. Like an offline refusal, a LINK_DISABLED
refusal is counted in no performance counter, neither in PERF0 (REQ_ACCEPTED)
nor in PERF1 (RETRY), and an event that is not logged adds to the overflow
count.

Note that the refusal changes nothing, also for a line that an agent cached
before the commit that made it remote. Its SF entry stays, and the agent's
EvictDirty of the line is refused like any other request, so the dirty data has
no place to go. Software must therefore make a range remote only while no
agent holds a line in it.

With the link enabled, a request for a remote line is admitted like a request
for a local line and forwarded to the remote home (protocol notes, Forwarding
to a remote socket's home node). Only the gateway's requests for remote lines
are still refused. They get RSP_COMP with ``err`` set exactly as above, and
are logged as LINK_MAP instead of LINK_DISABLED. The link enable, the link
agent id, the gateway id and GW_RESERVE act on requests admitted from the
second cycle after the commit on, as the map does.

The accepted commit that enables the link sets LINK_STATUS.LOCKED, which only
reset clears. While LOCKED is set, a write to CFG_LINK or to a map register
completes with ``pslverr_o`` and has no effect, so the link can be disabled
and the map changed only after a reset. The other shadow registers can still
be written and committed.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - LINK_STATUS field
     - Bits
     - Meaning
   * - LOCKED
     - [0]
     - The link was enabled since reset.
   * - READY
     - [1]
     - This slice has finished initialization (``link_ready_o``).
   * - REMOTE_READY
     - [2]
     - The remote home has finished initialization (``link_ready_i``).

While the link is enabled, the tracker entries are shared out as follows.

* Four entries are kept for link snoops and are never taken by a request.
* GW_RESERVE entries are taken only by requests of the gateway agent, and one
  of them only by its EvictClean, EvictDirty and WriteClean. A request for a
  remote line never takes one of them, because the gateway's requests are all
  for local lines.
* Each class keeps its reservation from CFG_RESERVE for the requests of the
  other agents. A gateway request never takes a class reservation. It takes the
  shared entries and the gateway reserve, and is counted apart from every class.
* The shared entries are the rest. A commit whose class reservations, link-snoop
  entries and GW_RESERVE add up to more than the tracker entries is rejected
  (REJECT_CAUSE [10]).

A retried request of the gateway gets its credit grant once the gateway has
room, also while other agents of its class wait for room ahead of it, and those
agents keep their place in the round-robin order. Such a grant never takes the
write-back entry, because the resend may be any retried request of the
gateway. A fresh gateway request waits only behind retried gateway requests of
its class, and a fresh EvictClean, EvictDirty or WriteClean of the gateway
waits behind none. A gateway request that waits for room never holds back the
other agents of its class. They are granted and admitted by the room of the
class while it waits, because the gateway is never one of the class's
candidates for a grant.

Entries held when the link is enabled stay with their transactions, so the
link-snoop entries and the gateway reserve can stay taken until the
transactions admitted before the commit have closed. Software should therefore
enable the link before the agents send requests. A later commit that raises a
class reservation likewise leaves the entries that other classes hold with
their transactions.

In that time no request is admitted past the entries open to requests, and a
request of another agent never takes an entry of the gateway reserve. A class
reservation counts as room only as far as free entries back it, and a request
that finds no room is retried. The shared limits of plain requests and of the
gateway are formed from the committed reservations, so new admissions leave
the entries that a raised reservation waits for. Only the gateway goes past
these limits, and only to make up its reserve (below).

A reservation waits for free entries after a commit that raises it, and every
reservation does after the commit that enables the link, which closes them
all. A waiting reservation grows in steps, one class a cycle, lowest class
first. A step takes the entries that the class already holds past its
reservation, or the free entries outside the backed reservations and the
link-snoop entries, less the entries that the gateway still lacks of its
reserve. Apart from those, every entry that frees outside the backed
reservations goes to the waiting raise.

The gateway keeps its reserve at all times. The reserve is GW_RESERVE entries,
counted over the gateway's requests that hold tracker entries and its unused
credit grants given while the link is enabled. Requests other than EvictClean,
EvictDirty and WriteClean fill at most GW_RESERVE - 1 of them, and while the
gateway holds no write-back one entry is kept for its next EvictClean,
EvictDirty or WriteClean, however many other entries it holds. Only within
these bounds can the gateway take entries past the committed limits, up to the
limits of the backed reservations. Beyond them it keeps to the committed
limits, which are the shared entries with the reserve added. A credit grant
that the gateway agent got before the link was enabled stays with its class,
and the resend that uses it is counted as a gateway request from then on.

A raised reservation is therefore in force at the latest once the transactions
admitted before the commit have closed, whatever the gateway sends. It is
usually in force much earlier, as soon as enough entries have freed. Until
every raised reservation is in force, the commit is in flight (STATUS.BUSY and
RESERVE_PENDING) and a further commit is rejected. The commit that enables the
link is in flight in the same way while any class reservation is non-zero,
because it closes them all.

Error log
~~~~~~~~~

The units report error events, and several can arrive in one cycle. A unit
reports one event a cycle. The snoop unit, the memory interface and the SF pipes
also report the number of further events they found in that cycle. While the log
is empty, the first event is logged. Within one cycle the source with the lowest
number wins, in this order: 0 ingress, 1 tracker, 2 snoop unit, 3 SF pipe 0, 4
SF pipe 1, 5 memory interface, 6 data buffer, 7 the configuration block itself,
8 the link unit. Source 8 gathers three reporters, which are taken in this order:
the ingress (LINK_DISABLED and LINK_MAP of requests), the link unit and the
tracker. Every other event, in that cycle and later, adds 1 to the
overflow count, which saturates at 0xFFFF. The further events that a unit
counted are among them. Writing 1 to ERR_STATUS bit 0 clears the log and the
overflow count. An event that arrives in the cycle in which that write takes
effect is logged.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - ERR_STATUS field
     - Bits
     - Meaning
   * - VALID
     - [0]
     - An error is logged (W1C).
   * - FATAL
     - [1]
     - The logged error is fatal.
   * - CODE
     - [7:4]
     - Error code, see below.
   * - AGENT
     - [15:8]
     - Agent of the logged error, where the event names one. For source 8:
       the requester for LINK_DISABLED and for LINK_MAP of a request, the link
       snoop's ``fwd_agent`` for LINK_MAP of a link snoop, the ``src`` of the
       LRSP or LDAT flit for CREDIT_OVERRUN on those channels and for
       LINK_UNEXPECTED and LINK_ERR_RESP that the link unit reports, and 0
       otherwise.
   * - OVERFLOW
     - [31:16]
     - Events not logged since the log was last cleared.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Code
     - Name
     - Event
   * - 1
     - REQ_OFFLINE
     - Request from an agent that is not online.
   * - 2
     - REQ_MALFORMED
     - Malformed request.
   * - 3
     - CREDIT_OVERRUN
     - Flit received without a credit.
   * - 4
     - UNEXPECTED_MSG
     - Response or data that no slot expects.
   * - 5
     - ECC_CORRECTED
     - Correctable directory error, fixed in place.
   * - 6
     - ECC_BODY_UNCORR
     - Uncorrectable error in an entry body.
   * - 7
     - ECC_TAG_UNCORR
     - Uncorrectable error in an entry tag. Fatal.
   * - 8
     - AXI_READ
     - RRESP error on a memory read.
   * - 9
     - AXI_WRITE
     - BRESP error on a memory write.
   * - 10
     - OFFLINE_TAG_LOST
     - An agent offline operation finished while a set was tag-lost, and the
       agent stays snoopable. Fatal, with the agent's id.
   * - 11
     - LINK_DISABLED
     - Request for a remote line while the link is disabled (source 8).
   * - 12
     - LINK_MAP
     - Request of the gateway for a line that the map makes remote, or a link
       snoop for a local line (source 8).
   * - 13
     - LINK_UNEXPECTED
     - Link message that no slot expects, malformed link message, or stash
       offer on LSNP (source 8).
   * - 14
     - LINK_ERR_RESP
     - Error response or data flagged with an error from the remote home
       (source 8).

An event that names a line also gives the line's set in ERR_LOCATION. The way
field is set only for the ECC events. An uncorrectable tag error gives the set
and the way, but ERR_LINE0 and ERR_LINE1 read 0 because the tag is lost. A link
flit without a credit is logged as CREDIT_OVERRUN from source 8.

ECC_CORRECTED counts corrected directory ways, whether or not an event for
them was logged. An SF pipe operation reports the lowest way with its most
severe error, counts every other way with an error as a further event, and adds
the number of ways it corrected to ECC_CORRECTED and to PERF15.

Interrupts
~~~~~~~~~~

``irq_o`` is high while any IRQ_STATUS bit is set whose IRQ_ENABLE bit is set.
The output is registered. It changes in the same cycle as the IRQ_STATUS bit
that causes the change, and one cycle after IRQ_ENABLE changes. An event in the
cycle in which a W1C of its IRQ_STATUS bit takes effect leaves the bit set.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - IRQ_STATUS field
     - Bits
     - Set when
   * - ERROR
     - [0]
     - An error event arrives whose unit raises an interrupt for it (credit
       overrun, unexpected message, uncorrectable ECC errors, AXI write error,
       agent offline after a tag loss, and every event of source 8).
   * - COMMIT_DONE
     - [1]
     - An accepted commit has finished.
   * - COMMIT_REJECTED
     - [2]
     - A commit was rejected.

Performance counters
~~~~~~~~~~~~~~~~~~~~

PERFn is at offset 0x100 + 4n. Each counter is 32 bits and wraps. In every
cycle it adds the number of units that report its event in that cycle (PERF15
adds the number of corrected ways, PERF29 the number of link reads open), and
a write to it clears it (an event in the same cycle starts the new count).

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - n
     - Event
     - Meaning
   * - 0
     - REQ_ACCEPTED
     - Requests admitted.
   * - 1
     - RETRY
     - RetryAck responses sent.
   * - 2
     - SF_HIT
     - Lookups that hit in the SF.
   * - 3
     - SF_MISS
     - Lookups that missed.
   * - 4
     - SNP_SENT
     - SNP flits sent.
   * - 5
     - FWD_SNP
     - Forwarding snoops sent.
   * - 6
     - SPEC_READ
     - Speculative memory reads queued (memory interface).
   * - 7
     - SPEC_CANCEL
     - Memory reads cancelled while still pending (memory interface).
   * - 8
     - AXI_READ
     - AR handshakes (memory interface).
   * - 9
     - AXI_WRITE
     - AW handshakes (memory interface).
   * - 10
     - BACKINV
     - Back-invalidation requests sent by the SF pipes (victims, SA hits,
       sweep removals and drains, uncorrectable bodies), counted at P4.
   * - 11
     - MIG_GRANT
     - Migratory exclusive grants.
   * - 12
     - MIG_DECAY
     - Migratory counter decrements.
   * - 13
     - REPLAY
     - Pipe replays.
   * - 14
     - ATOMIC
     - Far atomics, counted at the first pass that is not replayed.
   * - 15
     - ECC_CORRECTED
     - Corrected directory ways.
   * - 16
     - DRAIN_MOVED
     - Entries of a draining way moved into a free way of their set.
   * - 17
     - DRAIN_BACKINV
     - Entries of a draining way back-invalidated with reason BI_DRAIN (no free
       way in the set, an SA entry, or an uncorrectable body in the same read).
   * - 18
     - STASH_OFFER
     - Stash offers made, counted at the pass that sends the offer to the snoop
       unit, once per stash. An offer that the snoop unit answers itself as a
       decline is counted here too.
   * - 19
     - STASH_ACCEPT
     - RSP_STASH_ACCEPT flits taken for an outstanding offer.
   * - 20
     - STASH_DECLINE
     - RSP_STASH_DECLINE flits taken for an outstanding offer, and offers that
       the snoop unit answers itself as a decline.
   * - 21
     - STASH_DROP
     - Stashes dropped, once per stash, at the pass that drops it: the first
       pass that is neither replayed nor sent to look up again, or the offer
       pass.
   * - 22
     - LINK_READ
     - ReadShared, ReadUnique and ReadOnce sent on LREQ.
   * - 23
     - LINK_UPGRADE
     - Upgrade sent on LREQ.
   * - 24
     - LINK_WRITEBACK
     - WriteClean and EvictDirty sent on LREQ.
   * - 25
     - LINK_EVICT_CLEAN
     - EvictClean sent on LREQ.
   * - 26
     - LINK_FORWARD
     - CleanShared, CleanInvalid, WriteUniqueFull, WriteUniquePtl and Atomic
       sent on LREQ.
   * - 27
     - LINK_RETRY
     - RSP_RETRY_ACK taken on LRSP in.
   * - 28
     - LINK_SNOOP
     - LSNP flits taken.
   * - 29
     - LINK_READ_CYCLES
     - Cycles from each send of a link read on LREQ to its RSP_RETRY_ACK, its
       response without data or its second data flit, summed over the reads
       counted in PERF22.
   * - 30
     - STASH_DROP_REMOTE
     - Stashes dropped because their line is remote, also counted in PERF21.

A stash answer that no offer expects is dropped as unexpected and counted
nowhere. A stash request that is refused or retried is not a stash and is
counted neither as an offer nor as a drop. Once every stash has completed,
PERF18 equals PERF19 plus PERF20, and PERF18 plus PERF21 equals the number of
write stashes and StashOnce requests admitted. SNP flits of an offer count in
PERF4 like any SNP flit, and an offer that the snoop unit answers itself sends
no flit.

A link request counts once in its type's counter, at its first send, and a
resend counts only in PERF27. Once every link read is done, PERF29 divided by
PERF22 is the mean time a link read waits on the link, retried sends included.
