Coherence protocol
==================

Firebrat-HN is the home of every line that hashes to its slice. The home keeps
an inclusive snoop filter (SF) over the private caches of the agents and
serializes all requests to a line in the order they arrive at the REQ port.
Agents hold lines in MOESI states. The home answers each request after it has
looked up the SF, snooped the agents that may hold the line, and collected or
forwarded the data. Messages travel on four credited channels (REQ, SNP, RSP,
DAT), whose ports and fields are given in the interface notes.

The decisions below are binding for the RTL, the reference model and the agent
bus-functional models.

Line states
-----------

Agent states
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - State
     - Meaning
     - May do without asking the home
   * - I
     - No copy.
     - Nothing.
   * - S
     - Clean or dirty copy that other agents may share. Not responsible for
       the data.
     - Read. Evict with EvictClean.
   * - E
     - Only copy, equal to memory.
     - Read, write (becomes M). Evict with EvictClean.
   * - M
     - Only copy, dirty.
     - Read, write. Evict with EvictDirty.
   * - O
     - Dirty copy, shared. Responsible for writing it back.
     - Read. Evict with EvictDirty.

An agent that evicts a line moves it into an eviction buffer (EB) and keeps it
there until the home answers the eviction. The EB state is the line state at
eviction (EB_M, EB_O, EB_E or EB_S), or EB_I once the EB has answered a snoop.
An EB in EB_I holds no data that the home needs.

Directory states
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - State
     - Meaning
   * - I
     - Entry free. A line with no entry (a miss) is held by no agent, except in
       a tag-lost set.
   * - SC
     - Clean sharers, memory current. The sharer field names them.
   * - SD
     - An owner that may hold the line dirty (O), plus sharers in S. The owner
       pointer names the owner, which is the designated forwarder.
   * - UX
     - One unique owner in E or M, named by the owner pointer.
   * - SA
     - Shared by all. Written after an uncorrectable error in the entry body.
       Any agent may hold the line, and dirty data may be anywhere.

An entry *names* an agent precisely when the agent is the owner pointer, one of
the four sharer pointers (Large build) or a bit of the precise sharer vector
(Small build). An entry *covers* an agent when it names it or when a coarse
group bit includes it (Large build after pointer overflow). The *holders* of an
entry are every agent it covers. SA covers every agent.

The SF entry and the tracker entry of a transaction in flight together name a
superset of the agents that hold the line. Once a transaction completes, the
entry alone does.

Messages
--------

Requests
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 20 14 46

   * - Request (opcode)
     - Agent state when sent
     - CompAck
     - Answers the requester can get
   * - ReadShared (REQ_READ_SHARED)
     - I
     - yes
     - DAT_COMP_DATA with S or E
   * - ReadUnique (REQ_READ_UNIQUE)
     - I
     - yes
     - DAT_COMP_DATA with E or M
   * - Upgrade (REQ_UPGRADE)
     - S, O
     - yes
     - RSP_COMP with E or M (the agent keeps its data), or DAT_COMP_DATA with
       E or M
   * - EvictClean (REQ_EVICT_CLEAN)
     - S, E (line moves to the EB)
     - no
     - RSP_COMP
   * - EvictDirty (REQ_EVICT_DIRTY)
     - M, O (line moves to the EB)
     - no
     - RSP_COMP, or RSP_COMP_DBID followed by two DAT_EVICT_DATA flits from
       the agent
   * - ReadOnce (REQ_READ_ONCE)
     - I
     - no
     - DAT_COMP_DATA with I
   * - WriteUniqueFull (REQ_WRITE_UNIQUE_FULL)
     - I
     - no
     - RSP_COMP_DBID followed by two DAT_WRITE_DATA flits, every byte enable
       set
   * - WriteUniquePtl (REQ_WRITE_UNIQUE_PTL)
     - I
     - no
     - RSP_COMP_DBID followed by two DAT_WRITE_DATA flits
   * - CleanShared (REQ_CLEAN_SHARED)
     - any
     - no
     - RSP_COMP
   * - CleanInvalid (REQ_CLEAN_INVALID)
     - any
     - no
     - RSP_COMP
   * - ReadExcl (REQ_READ_EXCL)
     - any
     - yes
     - DAT_COMP_DATA with S
   * - StoreExcl (REQ_STORE_EXCL)
     - any
     - on success
     - RSP_EXCL_FAIL, RSP_COMP with E or M, or DAT_COMP_DATA with E or M
   * - Atomic (REQ_ATOMIC)
     - any
     - no
     - RSP_COMP_DBID, two DAT_ATOMIC_DATA flits from the agent, then two
       DAT_ATOMIC_RESULT flits
   * - StashOnceShared (REQ_STASH_ONCE_SHARED)
     - any
     - no
     - RSP_COMP
   * - StashOnceUnique (REQ_STASH_ONCE_UNIQUE)
     - any
     - no
     - RSP_COMP

Every request can also be answered with RSP_RETRY_ACK (not admitted, see
Retry) or with RSP_COMP and err set (refused, nothing changed).

A WriteUniqueFull or WriteUniquePtl with ``stash`` set is a write stash. It and
the two StashOnce requests name a stash target in ``stash_tgt``, and the home
offers the line to that agent (see Cache stashing). The requester of a write
stash sees exactly the answers of the plain write.

Snoops
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Snoop (opcode)
     - Purpose
   * - SNP_SHARED
     - Keep at most a shared copy. Dirty data goes to the home.
   * - SNP_CLEAN_SHARED
     - Keep the line but clean it. Dirty data goes to the home.
   * - SNP_UNIQUE
     - Invalidate. Dirty data goes to the home.
   * - SNP_CLEAN_INVALID
     - Invalidate. Dirty data goes to the home. Used by back-invalidations,
       broadcasts and CleanInvalid.
   * - SNP_SHARED_FWD
     - Forward a shared copy to the requester (fwd_agent, fwd_txn_id).
   * - SNP_UNIQUE_FWD
     - Forward the line to the requester, M if dirty and E if clean, and keep
       nothing.
   * - SNP_UNIQUE_FWD_CLEAN
     - Migratory grant. Forward the line to the requester as E, keep nothing,
       send dirty data to the home.
   * - SNP_STASH_SHARED
     - Stash offer of a StashOnceShared. The line is granted S, or E, on an
       accept.
   * - SNP_STASH_UNIQUE
     - Stash offer of a StashOnceUnique (granted E) or a write stash (granted
       M).

A stash offer is answered only with RSP_STASH_ACCEPT or RSP_STASH_DECLINE,
never with a snoop response or data.

Responses and data
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - Message
     - Direction
     - Use
   * - RSP_COMP
     - home to agent
     - Request done without data. ``state`` is the granted state for an
       Upgrade or StoreExcl. With ``err`` set, the request was refused.
   * - RSP_COMP_DBID
     - home to agent
     - Send the write, eviction or operand data to ``slot``.
   * - RSP_RETRY_ACK
     - home to agent
     - Request not admitted. Wait for a credit grant of class ``qos``.
   * - RSP_CREDIT_GRANT
     - home to agent
     - Resend one retried request of class ``qos``.
   * - RSP_EXCL_FAIL
     - home to agent
     - StoreExcl failed, nothing changed.
   * - RSP_SNP_RESP
     - agent to home
     - Snoop answered without data. ``state`` is the state kept.
   * - RSP_SNP_RESP_FWDED
     - agent to home
     - Snoop answered, line forwarded to the requester. ``state`` is the
       state kept, ``fwd_state`` the state passed.
   * - RSP_COMP_ACK
     - agent to home
     - The requester or the stash target has its grant. ``slot`` is the home
       slot of the grant.
   * - RSP_STASH_ACCEPT
     - agent to home
     - Stash offer taken. ``slot`` is the offer's slot, ``txn_id`` the id under
       which the target takes the grant.
   * - RSP_STASH_DECLINE
     - agent to home
     - Stash offer refused. ``slot`` is the offer's slot.
   * - DAT_COMP_DATA
     - home or owner to requester, home to stash target
     - Grant with data, two flits. ``state`` is the granted state.
   * - DAT_WRITE_DATA, DAT_EVICT_DATA, DAT_ATOMIC_DATA
     - agent to home
     - Data after RSP_COMP_DBID, two flits, byte enables in ``be``.
   * - DAT_SNP_RESP_DATA
     - agent to home
     - Snoop answered with dirty data, two flits. ``state`` is the state kept,
       ``fwd_state`` is S or E when the agent also forwarded and I otherwise.
   * - DAT_ATOMIC_RESULT
     - home to agent
     - Old value of a far atomic, two flits.

Every data message is two flits, ``flit_idx`` 0 then 1. A snoop response is one
RSP flit or one two-flit DAT message, never both.

Agent rules
-----------

The home relies on these rules, and the agent models of the testbench follow
them.

* An agent sinks SNP, RSP and DAT flits without condition. It never waits for
  one of its own requests to finish before it answers a snoop.
* An agent has at most one request outstanding per line, evictions included.
* An agent never drops a line silently. S and E lines leave by EvictClean, M and
  O lines by EvictDirty.
* An agent keeps an evicted line in its EB until the home answers the eviction,
  and answers snoops for that line from the EB.
* Once the EB has answered a snoop, it is EB_I. If the home then asks for the
  eviction data (RSP_COMP_DBID), the agent sends both DAT_EVICT_DATA flits with
  every byte enable clear, so the home writes nothing.
* An agent that receives DAT_COMP_DATA takes its data and granted state,
  whatever it held before. An agent that sent Upgrade or StoreExcl therefore
  accepts data when the home serves the request as a ReadUnique.
* An agent that receives RSP_COMP for an Upgrade or StoreExcl keeps its own
  data and takes the granted state.
* The requester answers every grant of ReadShared, ReadUnique, Upgrade, ReadExcl
  and a successful StoreExcl with RSP_COMP_ACK carrying the grant's ``slot``, and
  only after it has taken the data or state. A stash target answers its stash
  grant in the same way. No CompAck follows an error, a retry, RSP_EXCL_FAIL or
  any other request, write stashes and StashOnce requests included.
* After RSP_COMP_DBID the agent sends both data flits to ``slot``, flit 0 first.
* An agent resends a request refused with RSP_RETRY_ACK only after a credit
  grant of its class, with ``allow_retry`` clear, and at most one resend per
  grant.
* Each StoreExcl is preceded by a ReadExcl to the same line. A ReadExcl arms the
  monitor, and a StoreExcl without one fails or succeeds as the monitor stands.

A stash target follows these rules as well.

* An agent answers every stash offer with exactly one RSP_STASH_ACCEPT or
  RSP_STASH_DECLINE carrying the offer's ``slot``, without waiting for any of
  its own requests.
* It must decline when it holds the line in any state, holds it in its EB in
  any EB state (EB_I included), or has a request outstanding for it, in flight
  to the home or waiting there. Otherwise it may accept or decline as it
  chooses.
* An accept carries a ``txn_id`` that differs from every other transaction the
  agent has outstanding. From the accept on, the agent treats the line as
  outstanding under that id, as if it had sent a request from I. It sends no
  request for the line until the grant has arrived.
* The grant is DAT_COMP_DATA with that ``txn_id`` and the offer's ``slot``. The
  agent takes the data and the granted state (S, E or M) and answers
  RSP_COMP_ACK with the same ``slot`` and ``txn_id``.

Agent transitions
-----------------

Requests and grants
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Event
     - From
     - Outcome at the agent
   * - Load miss
     - I
     - Send ReadShared. DAT_COMP_DATA gives S or E. Send CompAck.
   * - Store miss
     - I
     - Send ReadUnique. DAT_COMP_DATA gives E or M. Send CompAck, then write
       (M).
   * - Store hit
     - S, O
     - Send Upgrade. RSP_COMP or DAT_COMP_DATA gives E or M. Send CompAck, then
       write (M).
   * - Store hit
     - E, M
     - Write, M. No message.
   * - Evict
     - S, E
     - Send EvictClean, line to the EB, state I. RSP_COMP frees the EB.
   * - Evict
     - M, O
     - Send EvictDirty, line to the EB, state I. RSP_COMP frees the EB.
       RSP_COMP_DBID makes the agent send the EB data (byte enables set for
       EB_M and EB_O, clear for EB_I) and free the EB.
   * - Stash request
     - any (write stash from I)
     - Send WriteUniqueFull or WriteUniquePtl with ``stash`` set, or
       StashOnceShared or StashOnceUnique. The write stash goes on as the plain
       write. A StashOnce ends with RSP_COMP and changes nothing at the
       requester, apart from the snoops it may receive.
   * - Stash offer accepted
     - I, no EB, no request for the line
     - Send RSP_STASH_ACCEPT. DAT_COMP_DATA gives S, E or M. Send CompAck.
   * - Stash offer declined
     - any
     - Send RSP_STASH_DECLINE. Nothing changes.
   * - Error response
     - any
     - Nothing changes. The request is over.

Snoops on a cached line
~~~~~~~~~~~~~~~~~~~~~~~

"data" means DAT_SNP_RESP_DATA to the home with the kept state, and "resp"
means RSP_SNP_RESP with the kept state. A forward is DAT_COMP_DATA sent to
``fwd_agent`` with ``txn_id`` = ``fwd_txn_id`` and ``slot`` = the snoop's slot,
answered to the home with RSP_SNP_RESP_FWDED.

.. list-table::
   :header-rows: 1
   :widths: 22 16 16 16 16 14

   * - Snoop
     - M
     - O
     - E
     - S
     - I
   * - SNP_SHARED
     - S, data
     - S, data
     - S, resp
     - S, resp
     - resp I
   * - SNP_CLEAN_SHARED
     - E, data
     - S, data
     - E, resp
     - S, resp
     - resp I
   * - SNP_UNIQUE, SNP_CLEAN_INVALID
     - I, data
     - I, data
     - I, resp
     - I, resp
     - resp I
   * - SNP_SHARED_FWD
     - O, forward S
     - O, forward S
     - S, forward S
     - S, forward S
     - resp I
   * - SNP_UNIQUE_FWD
     - I, forward M
     - I, forward M
     - I, forward E
     - I, forward E
     - resp I
   * - SNP_UNIQUE_FWD_CLEAN
     - I, forward E, data (fwd_state E)
     - I, forward E, data (fwd_state E)
     - I, forward E
     - I, forward E
     - resp I
   * - SNP_STASH_SHARED, SNP_STASH_UNIQUE
     - decline
     - decline
     - decline
     - decline
     - accept or decline (decline with a request outstanding)

An agent in I never forwards. The home then supplies the data itself. A stash
offer changes no state at the agent until its grant arrives.

Snoops on an eviction buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every snoop answered from an EB leaves the EB in EB_I and reports kept state I.

.. list-table::
   :header-rows: 1
   :widths: 30 24 24 22

   * - Snoop
     - EB_M, EB_O
     - EB_E, EB_S
     - EB_I
   * - SNP_SHARED, SNP_CLEAN_SHARED, SNP_UNIQUE, SNP_CLEAN_INVALID
     - data (I)
     - resp I
     - resp I
   * - SNP_SHARED_FWD
     - forward S, data (I, fwd_state S)
     - forward S, fwded (I, S)
     - resp I
   * - SNP_UNIQUE_FWD, SNP_UNIQUE_FWD_CLEAN
     - forward E, data (I, fwd_state E)
     - forward E, fwded (I, E)
     - resp I
   * - SNP_STASH_SHARED, SNP_STASH_UNIQUE
     - decline
     - decline
     - decline

The forwarded copy from an EB is always clean, because the dirty data goes to
the home in the same answer. A stash offer leaves the EB as it is.

Home rules
----------

Serialization
~~~~~~~~~~~~~

Requests to one line are served one at a time, in the order in which they were
admitted at the REQ port. A request whose line has a transaction in flight
waits in that line's chain. A request whose line is under back-invalidation
waits until that back-invalidation has written its data and freed. A
transaction completes when every snoop response is in, all data is delivered,
the CompAck has arrived where one is due, every memory read it issued has
returned and both W beats of every memory write it made are accepted. A stash
also waits for the target's answer to its offer, and after an accept for the
target's CompAck. Only then does the next request of the chain look up the SF.

Snoop targets
~~~~~~~~~~~~~

* Shared-type requests (ReadShared, ReadExcl, ReadOnce, CleanShared,
  StashOnceShared) snoop only the owner of an SD or UX entry, and the requester
  or stash target where the entry covers it. Sharers are clean and keep their
  copies.
* Unique-type requests (ReadUnique, Upgrade served as a ReadUnique, StoreExcl,
  WriteUniqueFull, WriteUniquePtl, CleanInvalid, Atomic, StashOnceUnique)
  snoop every holder. A write stash snoops like the plain write.
* The requester is a holder like any other. It is left out of the targets only
  for an Upgrade (or StoreExcl) served as an Upgrade. In every other case an
  entry that names or covers the requester gets it snooped, so dirty data the
  requester holds reaches the home before the request is served. The same holds
  for a stash target that the entry covers.
* A forwarding snoop is sent only when its target is the owner, the owner is
  not the requester, and the owner is the only target. Otherwise the job uses
  the non-forwarding opcode (SNP_SHARED for SNP_SHARED_FWD, SNP_UNIQUE for
  SNP_UNIQUE_FWD and SNP_UNIQUE_FWD_CLEAN) for every target, and the home
  supplies the data after all responses are in.
* Broadcasts (tag-lost misses, SA entries) go to every snoopable agent, the
  requester included.

Data and grants
~~~~~~~~~~~~~~~

* Every data message that reaches the home in a snoop response is written to
  memory with its byte enables as strobes. The slot of the snooping
  transaction always accepts it.
* When the home supplies data after snoops, it sends the snoop data if a snoop
  returned data and the memory data otherwise. Snoop data replaces memory data
  in the slot, whichever arrives first.
* A grant with data from the home is never M, because the home has written any
  dirty data to memory. Only an owner forwarding on SNP_UNIQUE_FWD passes M,
  and the home grants M only to the target of an accepted write stash, whose
  line has not been written to memory.
* The home sends a unique grant (ReadUnique, Upgrade, StoreExcl, a stash
  grant of E or M) only after every snoop response of the transaction is in. A
  forwarded unique grant comes from the only other holder, which gives up the
  line as it forwards.
* If a forwarding snoop comes back without a forward (the owner answered I),
  the home supplies the data itself, with the state the forward would have
  given (S for SNP_SHARED_FWD, E for the unique forwards).
* A requester that got E or M by a unique forward may write before the old
  owner's dirty data reaches the home. The home still writes that older data to
  memory. This is safe, because the requester now holds the line dirty and the
  line's chain stays closed until the snoop response is in.

Home transitions
----------------

R is the requester and O the owner pointer of an SD or UX entry. "Holders" are
all agents the entry covers (the requester included where it is covered). Each
table row gives the snoop the first pass sends, where the data comes from, the
granted state and the entry the first pass writes. Where a completion pass
follows, the entry is adjusted again from the snoop summary (see Completion
pass). A request that allocates on a miss may victimize another line (see
Victims). SA entries and tag-lost sets follow their own rules and are not
repeated in these tables.

ReadShared and ReadExcl
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 22 16 10 28

   * - Entry
     - Snoop
     - Data to R
     - Grant
     - Entry after the first pass
   * - miss
     - none
     - memory
     - E (ReadExcl S)
     - UX, owner R (ReadExcl SC {R})
   * - SC
     - none
     - memory
     - S
     - SC, sharers + R
   * - SD or UX, O not R, R not covered
     - SNP_SHARED_FWD to O
     - forwarded by O
     - S
     - SD, owner O, sharers + R, then completion pass
   * - SD or UX, O not R, R covered
     - SNP_SHARED to O and R
     - home after responses
     - S
     - SD, owner O, sharers + R, then completion pass
   * - SD or UX, O not R, migratory grant, holders other than R = {O}, R not
       covered
     - SNP_UNIQUE_FWD_CLEAN to O
     - forwarded by O
     - E
     - UX, owner R, mig_grant set
   * - SD, O not R, migratory grant, any other case
     - SNP_UNIQUE to every holder
     - home after responses
     - E
     - UX, owner R, mig_grant set
   * - SD or UX, O = R (ReadExcl from an owner)
     - SNP_SHARED to R
     - home after responses
     - S
     - SC, sharers + R

The migratory grant applies to ReadShared only, when migratory mode is on and
the entry counter has reached the threshold. ReadExcl never grants E, so every
agent that writes after a ReadExcl goes through an Upgrade or StoreExcl and
clears the other monitors. ReadExcl arms the requester's monitor (MON_ARM) at
its first pass. A ReadShared that grants E clears every other monitor on the
line (MON_CLEAR_LINE).

ReadUnique
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 24 20 10 20

   * - Entry
     - Snoop
     - Data to R
     - Grant
     - Entry after the first pass
   * - miss
     - none
     - memory
     - E
     - UX, owner R
   * - SC
     - SNP_UNIQUE to every holder
     - memory, after responses
     - E
     - UX, owner R
   * - SD or UX, holders other than R = {O}, R not covered
     - SNP_UNIQUE_FWD to O
     - forwarded by O
     - M or E (owner)
     - UX, owner R
   * - SD or UX, any other case
     - SNP_UNIQUE to every holder
     - home after responses
     - E
     - UX, owner R

ReadUnique clears every other monitor on the line.

Upgrade and StoreExcl
~~~~~~~~~~~~~~~~~~~~~

An Upgrade is served as an Upgrade only when the entry names R precisely (owner,
sharer pointer or precise vector bit). A requester covered only by a coarse
group bit, a miss and an SA entry all make it a ReadUnique, answered with data.

.. list-table::
   :header-rows: 1
   :widths: 30 26 12 12 20

   * - Entry
     - Snoop
     - Answer
     - Grant
     - Entry after the first pass
   * - names R precisely
     - SNP_UNIQUE to every holder except R
     - RSP_COMP after responses
     - M if O = R, else E
     - UX, owner R
   * - any other case
     - as ReadUnique
     - DAT_COMP_DATA
     - as ReadUnique
     - UX, owner R

A StoreExcl first checks the requester's monitor. If the monitor is not armed
on this line, the home answers RSP_EXCL_FAIL and changes nothing (no snoop, no
entry write, no monitor change, no CompAck). If it is armed, the StoreExcl is
served exactly as an Upgrade by the table above. Upgrade and a successful
StoreExcl clear every other monitor on the line. The requester's own monitor
stays armed.

EvictClean and EvictDirty
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Request and entry
     - Answer
     - Entry after the first pass
   * - EvictClean, entry names R
     - RSP_COMP
     - R removed. UX becomes I. SD with O = R becomes SC, or I without
       sharers. SC without sharers becomes I.
   * - EvictClean, any other case
     - RSP_COMP
     - unchanged
   * - EvictDirty, O = R (SD or UX)
     - RSP_COMP_DBID, then two DAT_EVICT_DATA flits written to memory with
       their byte enables as strobes
     - R removed as owner. UX becomes I. SD becomes SC, or I without sharers.
   * - EvictDirty, entry names R but O is not R
     - RSP_COMP, no data
     - R removed
   * - EvictDirty, any other case (stale after a crossing snoop, coarse cover,
       miss)
     - RSP_COMP, no data
     - unchanged

Data is asked for only when the owner pointer names the evicting agent. A
coarse group bit or a sharer pointer never makes the home take eviction data,
because an agent in M or O is always the owner. Evictions never snoop, never
allocate and send no CompAck.

WriteClean
~~~~~~~~~~

The home serves WriteClean for every agent. The request and its agent rules
are under Forwarding to a remote socket's home node, The WriteClean request.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Entry
     - Answer
     - Entry after the first pass
   * - UX, O = R
     - RSP_COMP_DBID, then two DAT_EVICT_DATA flits written to memory with
       their byte enables as strobes
     - unchanged (R now in E)
   * - SD, O = R
     - as above
     - SC, R becomes a sharer
   * - miss in a tag-lost set
     - as above, no broadcast
     - no entry
   * - any other case (stale after a crossing snoop, R named but not O,
       coarse cover, miss)
     - RSP_COMP, no data
     - unchanged

Like an eviction, WriteClean never snoops, never allocates and sends no
CompAck. It changes no monitor and no migratory field. For a remote line the
memory write is the proxy's own WriteClean on the link.

ReadOnce and CleanShared
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 30 30 20

   * - Entry
     - Snoop
     - Answer
     - Entry after the first pass
   * - miss
     - none
     - ReadOnce: DAT_COMP_DATA I from memory. CleanShared: RSP_COMP.
     - no entry
   * - SC
     - none
     - as for a miss
     - unchanged
   * - SD or UX, R not covered
     - SNP_CLEAN_SHARED to O (also when O = R)
     - ReadOnce: DAT_COMP_DATA I, snoop data or memory. CleanShared: RSP_COMP
       after responses and after the W beats of any collected data.
     - unchanged, then completion pass
   * - SD or UX, R covered
     - SNP_CLEAN_SHARED to O and R
     - as in the row above
     - unchanged, then completion pass

CleanInvalid, WriteUniqueFull, WriteUniquePtl and Atomic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These requests leave no cached copy. None of them allocates an entry. On a hit
the first pass writes the entry I, and the tracker entry covers the holders
until their snoop responses are in.

.. list-table::
   :header-rows: 1
   :widths: 18 24 58

   * - Request
     - Snoop on a hit
     - Answer
   * - CleanInvalid
     - SNP_CLEAN_INVALID to every holder
     - RSP_COMP after all responses and after both W beats of any collected
       data. On a miss RSP_COMP at once.
   * - WriteUniqueFull, WriteUniquePtl
     - SNP_UNIQUE to every holder
     - RSP_COMP_DBID after all responses (at once on a miss). The write data is
       merged over any snoop data in the slot and the whole line is written. If
       no snoop returned data, the write goes to memory with the flits' byte
       enables as strobes, also when a memory read of the line returned with an
       error.
   * - Atomic
     - SNP_UNIQUE to every holder
     - RSP_COMP_DBID once all responses are in and the old line (snoop data,
       else memory) is in the slot. The operand flits are applied to the old
       line, DAT_ATOMIC_RESULT returns the old value and the new line is
       written to memory.

WriteUniqueFull, WriteUniquePtl and Atomic clear every other monitor on the
line. CleanInvalid changes no monitor.

Write stashes and StashOnce
~~~~~~~~~~~~~~~~~~~~~~~~~~~

T is the stash target. The tables give the first pass of a stash that the first
pass does not drop (Stash drops, under Cache stashing). A dropped stash is
served as its base request instead: a write stash as the plain write, and a
StashOnce with RSP_COMP and nothing else. The offer never leaves at the first
pass. It leaves from the offer pass, the completion pass that the tracker makes
once the first pass stands and every snoop response of the first pass is in
(see Completion pass), so "Offer" in the tables says only what the offer pass
waits for. A hit includes an entry in coarse mode and an entry that covers R or
T.

Write stash (WriteUniqueFull or WriteUniquePtl with ``stash`` set), offer
SNP_STASH_UNIQUE, grant M:

.. list-table::
   :header-rows: 1
   :widths: 14 26 30 30

   * - Entry
     - Snoop
     - Offer
     - Entry after the first pass
   * - miss
     - none
     - WriteUniqueFull: at once. WriteUniquePtl: once the old line is in the
       slot.
     - allocated, UX, owner T
   * - SC, SD or UX
     - SNP_UNIQUE to every holder
     - every snoop response (WriteUniquePtl: and the old line in the slot)
     - UX, owner T

The writer gets RSP_COMP_DBID as for the plain write (at the first pass on a
miss, after every snoop response on a hit), except that a WriteUniquePtl stash
sends it only once every snoop response is in and the old line is in the slot
(snoop data, else memory), as an atomic does. When a snoop response of the
first pass brought dirty data, the writer's RSP_COMP_DBID also waits for T's
answer, and after an accept until both W beats of the memory write of that
data are accepted, because the write data is merged over the snoop data in the
slot. The
line sent to T is the write data merged over the slot, so T gets the whole new
line.

StashOnceUnique, offer SNP_STASH_UNIQUE, grant E:

.. list-table::
   :header-rows: 1
   :widths: 22 24 14 20 20

   * - Entry
     - Snoop
     - Offer
     - Data to T
     - Entry after the first pass
   * - miss
     - none
     - at once
     - memory
     - allocated, UX, owner T
   * - SC, SD or UX, T not named
     - SNP_UNIQUE to every holder
     - every snoop response
     - snoop data, else memory
     - UX, owner T

StashOnceShared, offer SNP_STASH_SHARED:

.. list-table::
   :header-rows: 1
   :widths: 20 18 12 18 10 22

   * - Entry
     - Snoop
     - Offer
     - Data to T
     - Grant
     - Entry after the first pass
   * - miss
     - none
     - at once
     - memory
     - E
     - allocated, UX, owner T
   * - SC, T not named
     - none
     - at once
     - memory
     - S
     - unchanged
   * - SD or UX, T not named, neither R nor T covered
     - SNP_SHARED to O
     - the response of O
     - snoop data, else memory
     - S
     - SC, sharers + O (O may be R)
   * - SD or UX, T not named, R or T covered
     - SNP_SHARED to O, and to R and T where the entry covers them
     - every response
     - snoop data, else memory
     - S
     - SC, sharers + O (O may be R)

An entry that names T precisely drops a StashOnce. T covered only by a coarse
group bit is not named, so T is offered the line and, where the entry makes it
a holder to snoop, is snooped first like any other holder. A StashOnceShared
that grants E is recorded and treated exactly as a ReadShared miss. A
StashOnceShared on a hit adds T to the entry only after T accepts, so a decline
changes nothing and no coarse group bit or overflow is ever taken back.

A StashOnce requester gets RSP_COMP (``state`` I, ``err`` clear) at the first
pass, dropped or not, before any snoop response or answer of T, and sends no
CompAck.

Completion pass
~~~~~~~~~~~~~~~

The tracker sends a transaction through its pipe a second time, after its snoop
summary is complete, in these cases only. A stash makes the passes of the
second table below instead.

.. list-table::
   :header-rows: 1
   :widths: 28 26 46

   * - First pass
     - Summary
     - Entry update
   * - SNP_SHARED_FWD (ReadShared, ReadExcl)
     - owner kept S
     - SC. The owner becomes a sharer, R stays a sharer.
   * -
     - owner kept O
     - SD unchanged, dirty-read flag set.
   * -
     - owner kept I
     - Owner removed, SC with the sharers and R. Any data was written to
       memory. If nothing was forwarded, the home sends R the data with S.
   * - SNP_CLEAN_SHARED (ReadOnce, CleanShared)
     - owner kept E
     - UX unchanged.
   * -
     - owner kept S
     - SC. The owner becomes a sharer.
   * -
     - owner kept I
     - Owner removed. SC with the remaining sharers, or I without any.
   * - Any snoop of the owner of a UX entry with mig_grant set, for a
       requester other than that owner
     - owner was clean
     - Counter decremented (saturating at 0). mig_grant cleared, unless the
       request was itself a new migratory grant.
   * -
     - owner was dirty
     - mig_grant cleared, unless the request was itself a new migratory grant.

The owner was dirty when it sent data to the home, forwarded M, or kept O.
fb_snoop reports this in ``snp_summary_t.dirty``.

A stash makes up to two completion passes of its own, the offer pass and the
answer pass. The offer pass follows once every snoop response of the first
pass is in, and for a WriteUniquePtl stash once the old line is also in the
slot (or its memory read has returned with an error). It is made by every
stash that its first pass does not drop, also when the first pass sent no
snoop. A stash other than a WriteUniquePtl stash that sent no snoop makes it
at once after the first pass, and a WriteUniquePtl stash always waits for its
old line first. The answer pass follows
T's answer where the table asks for it. A stash is never a case of the rows
above, because its snoops never forward and never count a migratory grantee
clean.

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Pass
     - Found or answered
     - Entry update and action
   * - Offer pass
     - entry SA
     - Stash dropped, no offer. Entry left SA.
   * -
     - set tag-lost, or a WriteUniquePtl stash whose old line came from
       memory with a read error (no snoop data)
     - Stash dropped, no offer. Entry updated as for a decline.
   * -
     - any other case
     - Offer sent. Entry unchanged.
   * - Answer pass, after a decline, when the first pass wrote UX with owner
       T (write stash, StashOnceUnique, StashOnceShared on a miss)
     - UX, owner T
     - Written I.
   * -
     - anything else (SA, or the way lost to a tag error)
     - Unchanged.
   * - Answer pass, after an accept of a StashOnceShared on a hit
     - SC
     - T added to the sharers.
   * -
     - anything else
     - Unchanged.

An accept of a stash whose first pass wrote UX with owner T, and a decline of a
StashOnceShared on a hit, make no answer pass.

SA entries
~~~~~~~~~~

An uncorrectable error in an entry body makes the entry SA, because its holders
are no longer known.

* If the way is not busy, the entry goes at once to a back-invalidation entry
  with a broadcast SNP_CLEAN_INVALID (reason BI_UNCORR), and the way is freed.
  A lookup that hit the way waits for that back-invalidation and looks up
  again, so it then misses.
* If the way is busy, the way is written SA with its tag kept. The transaction
  holding it finishes with what its first pass decided, and a completion pass
  that finds SA leaves it SA. When the transaction completes, the tracker issues
  PIPE_BI_RETIRE for the line before it releases the chain, and the entry moves
  to a broadcast back-invalidation as above.
* A lookup that hits an SA entry is handled like a lookup that found the error.

Every agent answers the broadcast per the snoop tables, and all dirty data is
written to memory, so no line is lost.

Tag-lost sets
~~~~~~~~~~~~~

An uncorrectable tag error loses the line address. The way is invalidated, the
set is marked tag-lost until reset, and agents may still hold lines of that set
that no entry covers.

* Every request that misses in a tag-lost set, apart from EvictClean,
  EvictDirty, WriteClean, StashOnceShared and StashOnceUnique, first broadcasts
  SNP_CLEAN_INVALID for its own line (the requester included). Dirty data is
  written to memory. The request is then served as a miss, with the snoop
  data, else memory, as its data. A stash in a tag-lost set is dropped, so a
  StashOnce there ends with RSP_COMP alone and a write stash is served as the
  plain write, broadcast included.
* An EvictDirty that misses in a tag-lost set gets RSP_COMP_DBID, and its data
  is written with its byte enables as strobes. If a broadcast had already
  reached the agent's EB, the byte enables are clear and nothing is written.
* An EvictClean that misses gets RSP_COMP as anywhere else.

An Upgrade from a dirty owner whose entry was lost is thus served as a
ReadUnique, and the broadcast collects the requester's own dirty data before the
home supplies the line.

The offline sweep works from entries, so it cannot find a line whose tag was
lost. An agent removed from the snoop set after a tag loss could keep a dirty
line of a tag-lost set that no broadcast reaches and no eviction can return.
The home therefore never lets an agent leave the snoop set while a set is
tag-lost.

* From the cycle after an ECC_TAG_UNCORR event reaches the configuration block,
  until reset, a commit that takes an agent offline is rejected like an invalid
  configuration (STATUS.REJECTED and STATUS.REJECT_TAG_LOST, COMMIT_REJECTED
  interrupt). Nothing changes, and the agent stays online.
* An offline operation that is in flight when a set becomes tag-lost still
  completes. A tag error whose event reaches the configuration block in the
  cycle of the commit or of the completion counts as well. The completion is
  reported as not shown empty (STATUS.OFFLINE_TAG_LOST, a fatal
  OFFLINE_TAG_LOST event with the agent's id, one for each agent of the sweep,
  and the ERROR interrupt).
* The agents of such an operation stay in the snoop set, and their EvictClean
  and EvictDirty are still served, until they are brought online again or the
  slice is reset. Their other requests are refused as offline. A broadcast for
  a miss in a tag-lost set therefore still reaches them, and their dirty lines
  in such a set still reach memory.

Such an agent must keep answering snoops, and it must not be powered down or
detached before it is brought online again or the slice is reset.

Victims and back-invalidation
-----------------------------

ReadShared, ReadExcl, ReadUnique, an Upgrade or StoreExcl served as a
ReadUnique, and a stash that its first pass does not drop allocate an entry on
a miss. If the set has no free live way, a
victim is chosen (see the architecture notes) and its entry moves to a
back-invalidation entry. The back-invalidation sends SNP_CLEAN_INVALID to every
holder of the victim (a broadcast for SA), writes any dirty data to memory and
frees after both W beats are accepted. A request to the victim line waits until
then. The allocating request does not wait for its victim.

Sweeps
~~~~~~

The sweep engine visits every set once per reconfiguration. For each live way it
does one of the following, taking one back-invalidation entry per visit.

* Way drain. A valid entry in a disabled way is moved into a free way of the
  same set (invalid, live, enabled for allocation and not busy), and the disabled
  way is written I. Agents see nothing of a move, and the entry keeps its holders,
  state and migratory field. An entry with no free way in its set, and every SA
  entry, moves to a back-invalidation entry (BI_DRAIN) with all its holders
  instead (a broadcast for SA), and the way is written I. An entry with an
  uncorrectable body error is handled as under SA entries. When the same sweep
  takes an agent offline, a moved entry that covers the agent is handled again
  in its new way.
* Agent offline. An entry that covers the agent gets a back-invalidation of that
  agent alone (BI_OFFLINE, SNP_CLEAN_INVALID). The agent is removed from the
  entry where it is named. A coarse group bit stays, so the entry still names a
  superset. An SA entry names nobody and may cover the agent, so it goes whole
  to a broadcast back-invalidation (BI_OFFLINE) and its way is written I.
* Way initialization. The newly enabled way is written I in every set.

A busy way is left pending, the tracker entry holding it is flagged, and the
next request of that line's chain is held until the sweep operation for the set
has passed P4. The flag stands only while the sweep still has the way pending.
Every sweep operation on the set renews it, and it drops when the sweep ends. A
request is therefore held only by a sweep that will pass its set again, and a
held request goes on when the sweep ends. A transaction holds the way it hit or
allocated until it completes, also when its first pass wrote the entry I
(CleanInvalid, WriteUnique, Atomic, EvictClean, EvictDirty). The offline sweep
leaves such a way pending although it is invalid, because the transaction may
still be snooping agents that its first pass removed from the entry. A drain
counts an invalid way as done even while it is busy, because no later pass of
the transaction writes it valid again (a completion pass changes only an entry
that it finds valid), and the drain only has to empty the way. For the offline
sweep, the sweep operation carries a mask of the ways already handled in the
current set (``pipe_op_t.sweep_done_ways``). Each way is handled once per
offline sweep, busy ways stay pending, and the sweep moves to the next set once
the mask holds every live way. Without the mask an entry whose coarse bit still
covers the agent would be visited forever.

A live way that an offline sweep operation finds not busy and not covering the
agent joins the mask at once. No later pass can make it cover the agent again:
the agent's installing transactions completed before the sweep started, a stash
to the agent whose first pass comes after the commit is dropped, and a move into
the way clears its mark. Without this, a set under steady traffic never came
back complete, because some way was busy again at every visit (about 1,000
visits, 8 to 23 cycles apart, in top_stash_mix_random_s12). Only ways that were
busy at a visit now stay pending. A transaction that takes such a way again
before the next visit keeps the set open, so the notes give no bound on the
sweep under traffic that stays on one set (README, Known issues).

Crossings
---------

A crossing is a snoop and a request of the same agent for the same line, in
flight at the same time. Agents answer snoops from what they hold when the
snoop arrives. These crossings are legal, with these outcomes.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Crossing
     - Outcome
   * - Any snoop meets the agent's pending EvictClean or EvictDirty
     - Answered from the EB (state I, dirty data to the home). The eviction
       later gets RSP_COMP without data, because the entry no longer names the
       agent as owner. In a tag-lost set it may get RSP_COMP_DBID, and the
       data goes with every byte enable clear.
   * - SNP_SHARED_FWD meets the owner's EvictDirty (a ReadShared racing the
       writeback)
     - The owner forwards a clean S copy to the requester and sends its dirty
       data to the home (DAT_SNP_RESP_DATA, state I, fwd_state S). The
       completion pass removes the owner, the entry becomes SC.
   * - SNP_UNIQUE_FWD_CLEAN meets the owner's EvictDirty (a migratory grant
       racing the writeback)
     - The owner forwards E and sends its dirty data to the home. The entry is
       UX with the requester as owner, and the eviction gets RSP_COMP.
   * - SNP_UNIQUE or SNP_CLEAN_INVALID meets the agent's pending Upgrade
     - The agent goes to I. The Upgrade no longer finds itself named and is
       served as a ReadUnique, answered with DAT_COMP_DATA.
   * - SNP_SHARED_FWD meets the pending Upgrade of the owner (O)
     - The owner forwards S and stays O. Its Upgrade is then served as an
       Upgrade with grant M.
   * - Any snoop meets a pending request sent from I
     - The agent answers RSP_SNP_RESP with I. This happens when a coarse group
       bit or a broadcast covers the agent.
   * - Any snoop meets a pending CleanShared, CleanInvalid, ReadExcl, StoreExcl,
       Atomic, StashOnceShared or StashOnceUnique sent from a cached state
     - The agent answers from its current state. The request is then served
       against the entry as it stands. A StashOnce that snoops its own
       requester may deliver the snoop and the RSP_COMP in either order.
   * - A snoop of a later transaction overtakes the RSP_COMP of a CleanShared,
       EvictClean, EvictDirty, StashOnceShared or StashOnceUnique on the way to
       the agent
     - The agent answers from its current state or EB. The late RSP_COMP
       changes nothing else.
   * - A stash offer meets the target's pending EvictClean or EvictDirty of the
       line (the line is in the EB)
     - The target declines and the EB stays as it is. The eviction is served
       after the stash against the entry as it then stands.
   * - A stash offer meets the target's own pending request for the line
     - The target declines. Its request waits in the line's chain and is served
       after the stash.

No other crossing can occur. A grant that needs CompAck, a stash grant
included, keeps the line's chain closed until the CompAck arrives, so no snoop
of a later transaction can reach the requester or the stash target before its
grant. After RSP_COMP_DBID no snoop for the line to the writer is in flight,
because every earlier transaction has collected its responses, no later one has
started, and the only snoop that a write stash can still send is its offer,
which goes to T and never to the writer. An accepted stash meets no snoop of
the line at T before its grant, for the same reason.

Unexpected messages
-------------------

The home drops a message that no transaction expects and logs
ERR_UNEXPECTED_MSG. Nothing else changes.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Message
     - Dropped when
   * - RSP_SNP_RESP, RSP_SNP_RESP_FWDED
     - the slot has no snoop response outstanding (an outstanding stash offer
       does not count)
   * - DAT_SNP_RESP_DATA
     - the slot has no snoop response outstanding (an outstanding stash offer
       does not count), or the flit index repeats
   * - RSP_STASH_ACCEPT, RSP_STASH_DECLINE
     - the slot has no stash offer outstanding
   * - RSP_COMP_ACK
     - the slot is not waiting for a CompAck. A stash slot waits for one from
       the accept until the CompAck arrives.
   * - DAT_EVICT_DATA, DAT_WRITE_DATA, DAT_ATOMIC_DATA
     - the slot has not sent RSP_COMP_DBID for a request of that type, or both
       flits are already in
   * - RSP_COMP, RSP_COMP_DBID, RSP_RETRY_ACK, RSP_CREDIT_GRANT, RSP_EXCL_FAIL,
       DAT_COMP_DATA, DAT_ATOMIC_RESULT, or an undefined opcode, arriving at
       the slice
     - always

The home does not check which agent answered a snoop or a stash offer, or
whether a kept state fits the snoop table. It ignores ``state`` and
``fwd_state`` on a stash answer. A flit that arrives without a credit is dropped and logged
as ERR_CREDIT_OVERRUN instead. Agents treat an unexpected message as a fatal
error.

Migratory detection
-------------------

Each entry has a 2-bit counter, a dirty-read flag and a migratory-grant flag
(``mig_t``). They are zero when the entry is allocated, by a stash as well, and
are kept as long as the entry is valid. What a stash does to them is given
under Cache stashing.

* A ReadShared or ReadExcl answered by an owner that kept O (it was dirty) sets
  the dirty-read flag in the completion pass.
* An Upgrade from an agent other than the owner, in SD with the dirty-read flag
  set, increments the counter (saturating at 3) and clears the flag. This
  counts whether the Upgrade is served as an Upgrade or as a ReadUnique.
* A StoreExcl changes neither the counter nor the dirty-read flag.
* When migratory mode is on and the counter has reached the threshold (1 to 3),
  a ReadShared that finds an owner other than the requester gets the migratory
  grant (SNP_UNIQUE_FWD_CLEAN, or SNP_UNIQUE when there are other holders). The
  requester gets E, the entry becomes UX with mig_grant set.
* When a later request of another agent snoops the grantee and finds it clean,
  the grant was wasted and the counter decrements (see Completion pass).

Because the prior owner forwards E and writes its dirty data back through the
home, the grantee is clean until it writes. A grantee that only reads is
therefore found clean, and the counter decays on read-mostly lines.

Exclusive monitors
------------------

The home keeps one monitor per agent, a line address and a valid bit.

* ReadExcl arms the requester's monitor on its line at the first pass.
* StoreExcl succeeds only if the requester's monitor is armed on its line.
* Every grant of E or M to an agent (ReadShared granting E, ReadUnique, Upgrade,
  a successful StoreExcl, a migratory grant) and every write of the line at the
  home (WriteUniqueFull, WriteUniquePtl, every Atomic) clears the monitors of
  all other agents on that line.
* Stashes change monitors at their first pass as given under Cache stashing.
* Taking an agent offline clears its monitor.

Monitors are checked and updated at P4, so the order between a StoreExcl and a
clearing request on the same line is the order of the line's chain.

Far atomics
-----------

The request carries the operation (``atomic_op``), the operand size
(``atomic_dword`` set for 64 bits) and the byte address of the operand, which
must be naturally aligned. Compare-swap must be aligned to twice the operand
size. A misaligned atomic is malformed and gets RSP_COMP with err set.

* The agent sends two DAT_ATOMIC_DATA flits. The operand sits in its own byte
  lanes of the flit that holds the address (flit 0 for offsets 0 to 31). For
  compare-swap the compare value sits at the address and the swap value in the
  operand-sized lanes just above it. The other flit carries every byte enable
  clear.
* The home applies the operation to the old line. Add wraps. Swap writes the
  operand. Compare-swap writes the swap value when the old value equals the
  compare value. Minimum and maximum compare signed (ATOMIC_SMIN, ATOMIC_SMAX)
  or unsigned (ATOMIC_UMIN, ATOMIC_UMAX).
* The home returns two DAT_ATOMIC_RESULT flits. The old operand-sized value sits
  in its own byte lanes of the flit that holds the address, with exactly those
  byte enables set. Every other lane is undefined and its byte enables are
  clear.
* The new line is written to memory in every case, including a compare-swap
  that does not match.

A memory read error on the old line sets ``err`` on the result. When no snoop
data replaced the old line, the operation is not applied and nothing is written
to memory, because the old value is unknown and no byte of a failed read may
reach memory. When snoop data replaced it, the operation is applied to the
snoop data and the new line is written as above, and ``err`` is clear, because
no data of the failed read was used.

Cache stashing
--------------

A stash asks the home to place a line in the cache of another agent, the stash
target T, so that T's first access to it hits. The usual case is an I/O agent
that writes a packet with a write stash naming the core that will read it. A
stash is a hint. T may decline it and the home may drop it, and in both cases
the request completes as its base request would, with the same line value.

Requests
~~~~~~~~

A write stash is a WriteUniqueFull or WriteUniquePtl with ``stash`` set. A
StashOnceShared or StashOnceUnique always has ``stash`` set and asks the home
to give T the line as it stands, shared or unique. ``stash_tgt`` names T. The
REQ ingress records, at admission, T's bit of the stash enable mask in the
active configuration, and the stash keeps that bit whatever later commits do.

A stash is one transaction. It holds its line's chain from admission until T
has declined, or has accepted and sent its CompAck, so every later request to
the line waits behind it, T's own included.

Offer and answer
~~~~~~~~~~~~~~~~

The home makes at most one offer per stash. The offer is one SNP flit to T
(``tgt`` T, the stash's ``slot`` and ``line``, ``fwd_agent`` and
``fwd_txn_id`` zero) and leaves only after every other snoop response of the
transaction is in. T therefore never has a snoop of the stash and its offer
outstanding at once, and when T takes the line no other agent holds a copy that
the grant does not allow. The offer always leaves from the offer pass (Home
transitions), never from the first pass.

The first pass is a lookup, and a lookup that was already in the pipe when an
older operation chose its line as a victim reads the set after the victim has
left. Such a pass is stale. The tracker drops it, waits for the
back-invalidation of the line and looks the line up again, as for any request.
A stale pass has sent no offer, because no first pass sends one, so the stash
makes its one offer from the offer pass after the lookup that stands. An
accept is therefore always granted the state of the tables, and PERF18 counts
one offer for the stash.

T answers with RSP_STASH_ACCEPT or RSP_STASH_DECLINE by the agent rules. If
``fb_snoop`` finds T no longer snoopable when the offer is due, it sends
nothing and the slot takes a decline at once, which is handled and counted like
a decline from T. We know of no sequence at the ports that reaches this,
because the first pass checks T and the offline sweep waits for the stash's
way, and the rule stands so that no offer ever waits for an answer that cannot
come.

Data and grant
~~~~~~~~~~~~~~

After an accept the home sends T both flits of DAT_COMP_DATA from the slot,
with ``tgt`` T, the ``txn_id`` of the accept, the stash's ``slot``, the
granted state and every byte enable set, once the line in the slot is
complete. For a write stash that is when both DAT_WRITE_DATA flits have been
merged in, for a StashOnce when the snoop data or the memory data is in. T
answers with RSP_COMP_ACK.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Stash
     - Grant
     - Memory
   * - Write stash, accepted
     - M
     - The written line is not written to memory. T holds the only and newest
       copy.
   * - Write stash, declined or dropped
     - none
     - Written exactly as the plain write would write it (below for
       WriteUniquePtl).
   * - StashOnceUnique
     - E
     - No write of its own.
   * - StashOnceShared on a miss
     - E
     - No write of its own.
   * - StashOnceShared on a hit
     - S
     - No write of its own.

Dirty snoop data is written to memory as for any snoop, also when the line then
goes to T.

A WriteUniquePtl stash gathers the old line into the slot before the write data
(snoop data, else memory), so that T can get a whole line. When it is declined,
or dropped at the offer pass, the merged line is written with every strobe set,
which leaves the same memory image as the plain partial write. When the old
line came from memory with a read error and no snoop data replaced it, the
stash is dropped at the offer pass, and the write data goes to memory with its
byte enables as strobes, as a plain partial write with no dirty copy on chip
does. The strobes follow the slot and not the reason of the drop, so an offer
pass that also finds SA or a tag-lost set writes the same way. No byte of a
failed read ever reaches memory.

A memory read error on the line of a StashOnce sets ``err`` on T's
DAT_COMP_DATA, and the state changes as without the error.

A StashOnce and a WriteUniquePtl stash read memory speculatively at admission
under the same conditions as a read. A stash that its first pass does not drop,
whose line can come from memory and that has no speculative read issues its
read at the first pass. A speculative read whose data was dropped, because the
line was chosen as a victim before the first pass, counts as none. A WriteUniqueFull stash reads nothing. A stash dropped
at its first pass issues no read, and its speculative read is cancelled or its
data dropped on return.

Stash drops
~~~~~~~~~~~

A dropped stash sends no offer and PERF21 counts it. At the first pass, the
stash is dropped when any of these holds:

* T is the requester (``stash_tgt`` equals ``src``),
* T is not online in the active configuration (offline, being taken offline,
  or kept snoopable after a tag loss),
* T's stash enable bit was clear at admission,
* the set is tag-lost, by an older mark or by an uncorrectable tag error in
  the pass's own read,
* the request is a StashOnce and the entry names T precisely.
* the line is remote, or T is the gateway agent while the link is enabled
  (see Forwarding to a remote socket's home node).

The base request then goes on alone. A write stash is served exactly as the
plain write, monitors included. A StashOnce gets RSP_COMP and nothing else: no
snoop, no entry write, no monitor change and no memory read.

A lookup that hits an SA entry is handled as any lookup is (a broadcast
back-invalidation, then a new lookup), so a stash decides its first pass on the
miss that follows. An entry that becomes SA later, while the stash holds its
way, drops the stash at the offer pass.

At the offer pass the stash is dropped when the entry is SA, when the set is
tag-lost, or when a WriteUniquePtl stash has its old line from memory with a
read error. The entry is then updated as the Completion pass table says, and
the base request completes with what its first pass decided: the writer of a
write stash gets its RSP_COMP_DBID and the line goes to memory, and a StashOnce
has already had its RSP_COMP.

Monitors and migratory fields
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Monitors change only at the first pass, whatever T answers later.

* A write stash that its first pass does not drop clears every monitor on the
  line, the writer's and T's included, because T may take the new line while
  its monitor is armed on the old one.
* A StashOnceUnique, and a StashOnceShared on a miss, that the first pass does
  not drop clear every monitor on the line except T's.
* A StashOnceShared on a hit and a dropped StashOnce change no monitor. A
  write stash dropped at its first pass changes monitors as the plain write.

For the migratory detector a stash is neither a dirty read nor an upgrade, and
its snoops never count a migratory grantee clean.

* An entry allocated by a stash starts with every migratory field zero.
* A first pass that writes UX with owner T over a hit keeps the counter and
  clears the dirty-read flag and ``mig_grant``.
* A StashOnceShared on a hit keeps all three fields, also where it turns SD or
  UX into SC.

Errors and reconfiguration during a stash
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Uncorrectable body error on the stash's entry while the stash holds the way.
  The SA rule for a busy way applies. An offer pass that finds SA drops the
  stash. An offer already sent goes on: an accept still gets its grant (M for a
  write stash, whose memory write is still skipped) and the answer pass leaves
  the entry SA. The broadcast that follows the stash's completion collects T's
  copy, M data included, and writes it to memory.
* Uncorrectable tag error on the stash's way. The way is invalidated and the
  set marked tag-lost. An offer pass that follows drops the stash. An offer
  already sent goes on, and the answer pass finds nothing to change. A line
  that T then holds is covered by the tag-lost rules like any line of a lost
  entry.
* T taken offline. A stash whose first pass comes after the commit that takes T
  offline is dropped. One whose first pass came before holds its way, so the
  offline sweep leaves the way pending until the stash completes. T is still
  snoopable until its offline operation completes, answers the offer, and may
  accept. The sweep then removes T's copy.
* Stash enable change. A stash keeps the bit of its admission (see
  Reconfiguration seen by agents).
* Requester taken offline. A stash admitted before the commit completes
  normally, like any admitted request.
* Reset. A reset loses every stash in flight. T, like every agent, must be
  reset with the slice, so an accepted stash whose grant never came is never
  left waiting.

Forwarding to a remote socket's home node
-----------------------------------------

The slice holds the proxy described here. It serves a remote line link first,
keeps the socket state in the SF entry with the SCU encoding, takes link snoops
into their reserved tracker entries and lets them pass transactions by the
passing rule, and sends the socket's write-backs (WriteClean, EvictClean,
EvictDirty) for transactions and for back-invalidations. It forwards
WriteUniqueFull, WriteUniquePtl, Atomic, CleanInvalid and CleanShared to the
remote home and drops stashes of remote lines. The link enable can be
committed, with its lock, and the gateway reserve is part of the admission
check. Where the RTL still differs from this section, the difference is listed
in the README under Known issues. The link model (Model checking, Link model)
checks the proxy with two local agents and a one-way SF against a remote home
with one remote agent, on one line.

In a two-socket server each socket is the home of its own part of the physical
address space. Agents still send every request to the slice that the line
hashes to, so a slice also receives requests for lines whose home is the slice
of the same index in the other socket. These are remote lines, and the others
local lines. A line is remote when its address falls in an enabled range of the
address map (interface notes, Link port). The slice forwards the work of a
remote line over its link port to that slice, the remote home.

For a remote line the slice is the proxy of its socket. Toward its own agents
it is the home, with every rule of the sections above. It keeps SF entries,
serializes the requests of a line in its chain and serves from its agents what
the socket's permission allows. Toward the remote home it is one agent, named
there by the link agent id, and it keeps the agent rules as one cache that
holds the union of its agents' copies. The other socket's requests for local
lines reach this slice as requests of the gateway agent (gateway id), and are
served as local lines with the differences given under Progress.

Link messages are the agent-side messages of this document. A link request
carries the link agent id in ``src``, the proxy's slot in ``txn_id``, the
class of the local request in ``qos`` (class 0 for a back-invalidation's
eviction) and ``allow_retry`` set on its first send. The remote home's answers
and snoops name the link agent id in ``tgt``, and its grants and forwards
carry the proxy's slot in ``txn_id``, by which the proxy finds the slot. The
proxy's CompAck and data carry the remote home's ``slot`` from the grant or
RSP_COMP_DBID. A snoop answer on LRSP out or LDAT out carries the
snoop's ``slot``.

Socket state
~~~~~~~~~~~~

The socket state of a remote line is I, S or unique (E or M at the remote
home). It is kept in the entry's state field, which takes the spare encoding
SCU for an SC entry whose socket holds the line unique. Local lines never use
SCU.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Entry of a remote line
     - Socket state
     - Meaning
   * - miss or I
     - I
     - No local agent holds the line. The socket has no copy, or its eviction
       is on the link.
   * - SC
     - S
     - Clean local sharers. The remote home names the link agent id as a
       sharer or covers it.
   * - SCU
     - unique
     - Clean local sharers. The remote home holds the link agent id as owner.
   * - SD, UX
     - unique
     - As for a local line. A local O or M copy needs a unique socket.
   * - SA
     - unknown
     - See Errors and reset of the link.

A way drain that moves the entry keeps its state, SCU included, and sends
nothing on the link. A first pass or completion pass of a request, or a
back-invalidation, that leaves a remote line with no local holder while the
socket holds it sends the socket's eviction (Memory operations of a remote
line). A link snoop that leaves no local holder answers with kept I instead.

The proxy never keeps O at the remote home. Where the agent snoop table would
keep O, it keeps S and sends the dirty data with its answer (Link snoops).

Link first
~~~~~~~~~~

A transaction of a remote line looks up its entry as a local line does. When
the row it would take needs the link, the lookup sends one link request and
nothing else: no snoop, no grant decision, no entry or monitor write, no
allocation and no victim. A row needs the link when the socket lacks the
permission that the grant needs (S or unique for a grant of S, unique for E, M
or an Upgrade), or when the row takes data from the home
(data column "memory", "home after responses" or "snoop data, else memory").
The link request is chosen from the table below. The lookup keeps the way it
hit busy, as a transaction holds its way, so the entry is never chosen as a
victim or moved by a drain while the answer is awaited, and no
back-invalidation can send a second link request for the line.

When the answer is in (the completion with its data in the slot, or RSP_COMP
of an Upgrade), the transaction makes its first pass. The pass runs the row of
a local line on the entry as it then stands, which link snoops may have
changed meanwhile, and takes the socket state from a grant. A ReadOnce answer
leaves the socket state as it is. If the entry as it stands needs a link
request that the answer does not satisfy, the pass again sends that request
and decides nothing, and the earlier data is dropped. A transaction that needs
no link request is served exactly as for a local line.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Local request
     - Socket I
     - Socket S
     - Socket unique
   * - ReadShared, ReadExcl
     - ReadShared
     - ReadOnce where the row takes home data
     - ReadOnce where the row takes home data
   * - ReadUnique, Upgrade or StoreExcl served as a ReadUnique
     - ReadUnique
     - ReadUnique
     - ReadOnce where the row takes home data
   * - Upgrade or StoreExcl that the entry names precisely
     - (not possible)
     - Upgrade
     - none
   * - ReadOnce
     - ReadOnce
     - ReadOnce
     - ReadOnce
   * - StoreExcl whose monitor is not armed
     - none, RSP_EXCL_FAIL
     - none, RSP_EXCL_FAIL
     - none, RSP_EXCL_FAIL

The link grant caps the local grant by the local row, and the entry is written
from what was granted.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Link answer
     - Socket state
     - Local request and first pass
   * - ReadShared, granted S
     - S
     - ReadShared and ReadExcl get S. The entry is SC with R added.
   * - ReadShared, granted E
     - unique
     - ReadShared takes the miss row (E, UX with owner R). ReadExcl gets S and
       the entry is SCU {R}.
   * - ReadUnique, granted E or M
     - unique
     - R gets the granted state, UX with owner R. From socket S the remote
       home snooped the link agent id first, so the entry is a miss by then.
   * - Upgrade, RSP_COMP with E
     - unique
     - The Upgrade row (RSP_COMP E, UX with owner R).
   * - Upgrade, DAT_COMP_DATA
     - unique
     - The entry no longer names R (a link snoop passed the request), so the
       request is served as a ReadUnique with the link data.
   * - ReadOnce, DAT_COMP_DATA I
     - unchanged
     - The link data stands where the row takes memory data. Snoop data
       replaces it as for a local line.

The proxy sends the link CompAck of a grant after the local requester's
CompAck, or at the first pass when no local CompAck follows (RSP_EXCL_FAIL, an
error). A link ReadShared, ReadUnique or ReadOnce is never speculative, because
the link has no cancel. The proxy sends ReadOnce and ReadUnique in any socket
state, where an agent sends them from I only.

A StoreExcl checks its monitor at the lookup and at the first pass, and
succeeds only at a first pass that finds the socket unique. Its Upgrade or
ReadUnique is sent only while the monitor is armed. When a link snoop that
passed it left the socket I, the monitor was cleared, so the first pass answers
RSP_EXCL_FAIL and keeps the socket's new unique state in the entry (SCU, or the
socket eviction when no local holder is left).

Memory operations of a remote line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The remote home stands where memory stands for a local line. Remote lines never
reach AXI.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Local operation
     - Link form
   * - Memory read
     - ReadOnce, or the socket's ReadShared, ReadUnique or Upgrade when the
       permission is missing (Link first).
   * - Memory write, socket keeps the line
     - WriteClean of the slot's line. The socket stays unique.
   * - Last local holder leaves (EvictClean, EvictDirty, victim, sweep,
       broadcast, a first pass that writes the entry I)
     - EvictDirty with the slot's line when the transaction holds dirty data
       for it, EvictClean otherwise. The socket state is I from that pass on.
   * - WriteUniqueFull, WriteUniquePtl, Atomic, CleanInvalid
     - The local part takes the line out of the socket (every holder snooped,
       entry written I, socket eviction), then the request is sent on LREQ
       with the requester's ``qos`` and executed at the remote home.
   * - CleanShared
     - The local part runs as for a local line (dirty data to the remote home
       by WriteClean). Once the WriteClean is answered, CleanShared is sent on
       LREQ.
   * - StashOnceShared, StashOnceUnique, write stash
     - Dropped at the first pass (Cache stashing, Stash drops), counted in
       PERF21 and, as its own drop reason, in STASH_DROP_REMOTE. A write stash
       then proceeds as the plain write. The gateway agent is never a stash
       target either, and such a stash is dropped in PERF21 alone.

A forwarded request passes the remote home's answers through. The requester
gets RSP_COMP_DBID when the link RSP_COMP_DBID is in, its data goes on to the
remote slot as it arrives, DAT_ATOMIC_RESULT is passed back, and RSP_COMP
follows the link RSP_COMP. In socket I the local part is empty. The socket's
eviction is answered (RSP_COMP, or the data sent after RSP_COMP_DBID) before
the forwarded request is sent, so the remote home sees the two in that order.

A link WriteClean, EvictClean or EvictDirty leaves once every local snoop
response of its transaction is in and its line is complete in the slot. A
back-invalidation entry of a remote line sends its eviction in the same way
and frees only after the link answer and, after RSP_COMP_DBID, its two
DAT_EVICT_DATA flits. An offline back-invalidation that leaves other holders
sends the WriteClean of its dirty data instead. A line has at most one link
request outstanding, because one transaction or back-invalidation at a time
works on it, and each sends its link requests one after the other.

A local forwarding snoop of a remote line (SNP_SHARED_FWD, SNP_UNIQUE_FWD,
SNP_UNIQUE_FWD_CLEAN to the owner) takes no home data, so its row sends no
ReadOnce. If it comes back with neither a forward nor data, which the agent
rules do not allow for an owner, the home cannot read the line without
deciding first. The requester then gets RSP_COMP with err set, the event is
logged (LINK_UNEXPECTED), and the entry keeps what the first pass wrote, which
still names a superset of the holders.

Link snoops
~~~~~~~~~~~

A snoop from the remote home (LSNP) is taken into one of four tracker entries
reserved for link snoops, with their slots. It looks up the SF like a request,
snoops the local holders, answers on LRSP out or LDAT out and updates the
entry in a completion pass as the local snoop summary gives (Completion pass).
A snoop that finds no entry and no transaction of its line is answered
RSP_SNP_RESP I. While a link snoop is open, later requests of its line wait
behind it as behind a transaction.

In the table, "data X" is DAT_SNP_RESP_DATA keeping X and "resp X" is
RSP_SNP_RESP keeping X. "With data" means that the snoop's slot holds dirty
data of the line, from a local snoop response or from the line of an own
WriteClean or EvictDirty that the snoop passed (Passing rule). A local
response's data replaces the older line in the slot. Where the table keeps S or
E and no local holder is left after the local snoops, the answer keeps I
instead and the socket state becomes I.

.. list-table::
   :header-rows: 1
   :widths: 22 20 30 28

   * - Link snoop
     - Socket S (SC)
     - Socket unique (SCU, SD, UX)
     - Socket state after
   * - SNP_SHARED, SNP_SHARED_FWD
     - no local snoop, RSP_SNP_RESP S
     - SNP_SHARED to the owner (none for SCU). SNP_SHARED: data S with data,
       else resp S. SNP_SHARED_FWD with data: DAT_COMP_DATA S to
       ``fwd_agent`` and DAT_SNP_RESP_DATA (S, ``fwd_state`` S). Without data:
       resp S, no forward.
     - S
   * - SNP_CLEAN_SHARED
     - no local snoop, RSP_SNP_RESP S
     - SNP_CLEAN_SHARED to the owner (none for SCU). Data E with data, else
       resp E.
     - unchanged
   * - SNP_UNIQUE, SNP_CLEAN_INVALID
     - the same opcode to every holder, RSP_SNP_RESP I
     - the same opcode to every holder. Data I with data, else resp I.
     - I
   * - SNP_UNIQUE_FWD
     - as SNP_UNIQUE
     - SNP_UNIQUE to every holder. With data: DAT_COMP_DATA M to
       ``fwd_agent`` and RSP_SNP_RESP_FWDED (I, M). Without data: resp I.
     - I
   * - SNP_UNIQUE_FWD_CLEAN
     - as SNP_UNIQUE
     - SNP_UNIQUE to every holder. With data: DAT_COMP_DATA E to
       ``fwd_agent`` and DAT_SNP_RESP_DATA (I, ``fwd_state`` E). Without data:
       resp I.
     - I
   * - SNP_STASH_SHARED, SNP_STASH_UNIQUE
     - RSP_STASH_DECLINE at once, no lookup, logged
     - RSP_STASH_DECLINE at once, no lookup, logged
     - unchanged

The entry after a link snoop is the entry of the local snoop summary with the
state from the last column: SC for S, SCU for a unique SC, and I for I. A
forward goes on LDAT out with ``tgt`` = ``fwd_agent``, ``txn_id`` =
``fwd_txn_id`` and ``slot`` = the snoop's ``slot``. The proxy never forwards a
clean line, because it holds no clean copy of its own. A forwarding snoop
answered without a forward is served by the remote home from its memory, which
is current because no local copy was dirty, as for an owner that answered I
(Home rules, Data and grants). The home completes such an answer of the
gateway by the Completion pass table for the kept state, and sends R the line
with the state the forward would have given (S for SNP_SHARED_FWD).

A link snoop that passes its line's own EvictClean or EvictDirty (socket I,
entry I) answers from the slot as the eviction buffer table gives for EB_M
(EvictDirty whose line was not yet given to a snoop) or EB_E, with the
difference that an EvictClean never forwards. The eviction's line then counts
as given, and after a later RSP_COMP_DBID its DAT_EVICT_DATA flits carry every
byte enable clear. A WriteClean whose line was given to a snoop does the same.

Whenever the socket state goes to I (the pass that writes the entry I and so
decides the socket eviction, or a link snoop's pass that leaves I), every
local exclusive monitor on the line is cleared, because writes at the remote
home no longer reach the socket.

Passing rule
~~~~~~~~~~~~

A link snoop waits behind the transaction or back-invalidation of its line,
except in two cases, where it passes and is served at once:

* the transaction waits for a link answer with nothing decided (Link first),
  until that answer is complete,
* every local part of the transaction or back-invalidation is over (snoop
  responses in, grants delivered and acknowledged) and only its own link
  requests are open: WriteClean, EvictClean, EvictDirty, or a forwarded
  CleanShared, CleanInvalid, WriteUniqueFull, WriteUniquePtl or Atomic with
  the data that it passes through.

A passing link snoop reads and writes the entry in the way that the passed
transaction keeps busy, and the passed transaction then finds the entry as the
snoop left it. Local parts never wait for the link, so a waiting link snoop
depends only on local agents. Because a passed transaction has decided nothing,
or has no local work left, no snoop reaches a local requester between its
decision and its grant. A link snoop also waits behind an earlier link snoop of
its line, so link snoops of one line are served in the order they arrive.

The WriteClean request
~~~~~~~~~~~~~~~~~~~~~~

WriteClean (REQ_WRITE_CLEAN, opcode 15) is a new request that the home serves
for every agent, the proxy's remote home included. An agent in M or O writes
its dirty line to the home and keeps a clean copy (M to E, O to S). It has no
stash and no CompAck.

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - Request
     - Agent state when sent
     - Answers the requester can get
   * - WriteClean (REQ_WRITE_CLEAN)
     - M, O (the line stays in the cache)
     - RSP_COMP, or RSP_COMP_DBID followed by two DAT_EVICT_DATA flits from
       the agent

Agent rules for WriteClean:

* The agent keeps the line in its state while the WriteClean is open. It may
  read and, in M, write it, and it answers snoops from its current state.
* On RSP_COMP_DBID it sends both DAT_EVICT_DATA flits of its current line,
  every byte enable set when it is then in M or O and clear otherwise, and
  goes M to E or O to S in the same step.
* On RSP_COMP nothing changes.
* It sends no other request for the line until the answer is in, and the line
  counts as a pending request for stash offers.

The home expects DAT_EVICT_DATA at a slot that sent RSP_COMP_DBID for a
WriteClean as for an EvictDirty (Unexpected messages). A WriteClean with
``stash`` set is malformed. A WriteClean of an agent that is offline or being
taken offline is refused as offline (ERR_REQ_OFFLINE), and the agent keeps
its line for the offline sweep to collect.

The home rows are under Home transitions, WriteClean. Crossings:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Crossing
     - Outcome
   * - Any snoop meets the agent's pending WriteClean
     - The agent answers from its current state. The WriteClean is then served
       on the entry as it stands. It gets RSP_COMP_DBID only while the owner
       pointer names the agent, and the agent then sends its line with the
       byte enables that its state at that time gives.
   * - A snoop of a later transaction overtakes the RSP_COMP of a WriteClean
     - The agent answers from its current state. The late RSP_COMP changes
       nothing.

After RSP_COMP_DBID no snoop of the line to the writer is in flight, for the
reason given under Crossings.

Progress
~~~~~~~~

A link snoop depends only on the local agents, which sink SNP, and on the
remote home, which sinks LRSP and LDAT. The proxy sinks LSNP without
condition into a queue of 112 entries (Small 64), as many as the remote home
has tracker and back-invalidation entries, since the remote home sends at most
one snoop to the gateway per entry. A full link therefore never stops the
remote home's SNP output, which its own agents share.

At the home, requests of the gateway agent are admitted into tracker entries
reserved for them (at least two, set in the link configuration), which
transactions of remote lines never take. They also take the shared entries,
never a class reservation (register notes, Address map and link). A transaction
for the other socket never waits for this socket's link, while a transaction of
a remote line waits for the other home, so without the reserve two linked
slices full of remote transactions would wait for each other. The four
link-snoop entries are taken by link snoops only. A link request refused with
RSP_RETRY_ACK waits in its tracker or back-invalidation entry for a credit
grant of its class and is resent with ``allow_retry`` clear.

The home serves the gateway by the tables as they stand. A ReadUnique or
ReadOnce from the gateway may come from a requester that the entry covers,
which is then snooped like any holder. The link requests of a back-invalidation
are evictions and WriteClean, which never allocate at the remote home, so they
never wait for a back-invalidation entry there.

A back-invalidation of a remote line holds its entry until its socket eviction
is answered, so an allocation that needs a back-invalidation entry can wait for
the other home. One entry of the gateway reserve is therefore kept for the
gateway's EvictClean, EvictDirty and WriteClean, so a socket eviction is always
admitted at the remote home. While a raised class reservation waits for free
entries, the gateway still keeps its reserve and this entry, because it may go
past the committed limits to make up its reserve and a raise leaves free what
it lacks (register notes, Address map and link). Two more rules keep a socket
eviction from waiting for a way or a back-invalidation entry of either slice.

* At the home, while the transaction at the head of a line's chain has missed
  outside a tag-lost set and replays for want of a way or a back-invalidation
  entry, every EvictClean, EvictDirty and WriteClean behind it in the chain is
  answered RSP_COMP at once, changes nothing and frees its tracker entry. A
  line without an entry names no agent, and the head can name only its own
  requester, which sends no eviction while its request is open, so these
  requests are stale in any order. The rule holds for every agent.
* At the proxy, a transaction that waits for a link answer gives up the way it
  hit when a passing link snoop writes the entry I. Its first pass then finds
  a miss and allocates as a miss does.

A socket eviction is stale exactly when a link snoop passed it, and then the
remote entry no longer covers the link agent id. At the remote home it waits
behind a transaction that hit, which needs only local agents and link snoops
that pass, or behind a miss, which answers it at once by the first rule. It
never shares its chain with another request of the gateway, because the proxy
has one link request per line. So every socket eviction is answered without
waiting for a way or a back-invalidation entry, and a back-invalidation entry
of a remote line frees once the eviction's answer is in. A transaction of a
remote line that still holds a way has a valid entry, so the remote entry
covers the link agent id and its link request hits there, and a hit takes no
way and no back-invalidation entry. The argument is made here by reading and
is not model-checked, because the link model has one line and one slice pair
with a one-way SF, and no second set to fill.

The first rule does not apply in a tag-lost set, where an EvictDirty or a
WriteClean that misses gets RSP_COMP_DBID. A cycle through a broadcast that
waits for a back-invalidation entry is therefore not excluded in a slice with a
tag-lost set (README, Known issues).

Errors and reset of the link
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Action
   * - Request for a remote line while the link is disabled
     - RSP_COMP with err set, nothing changed, logged (LINK_DISABLED). The
       request takes no tracker entry and is not retried. A malformed request
       is refused as malformed, and one of an offline agent as offline, before
       this check.
   * - Request of the gateway agent for a line that the map makes remote, or
       a link snoop for a local line
     - The request gets RSP_COMP with err set. The snoop is answered
       RSP_SNP_RESP I. Both are logged (LINK_MAP).
   * - Error response on LRSP in (``err`` set)
     - The local requester gets RSP_COMP with err set, and the socket state
       is not changed. Logged (LINK_ERR_RESP).
   * - Link data flagged with ``err``
     - Passed on flagged, as data of a memory read error is (Retry and
       errors), with the grant's state change. Logged (LINK_ERR_RESP).
   * - Unexpected or malformed link message, link flit without a credit
     - Dropped and logged (LINK_UNEXPECTED, CREDIT_OVERRUN) like one from an
       agent, except that a link snoop is always answered.
   * - Gateway agent taken offline
     - As for any agent (Reconfiguration seen by agents). The requests that
       the other slice forwards then get error responses, and the offline
       sweep here takes this slice's lines back from the other slice with
       snoops that arrive there as link snoops.
   * - Uncorrectable body error on a remote line's entry (SA)
     - The broadcast back-invalidation collects every local copy and then
       sends the socket eviction (EvictDirty with collected data, else
       EvictClean). An eviction that the remote home finds stale is answered
       RSP_COMP. A link snoop that hits SA waits for the broadcast and then
       passes the back-invalidation, whose only open item is the eviction.
   * - Miss of a remote line in a tag-lost set
     - The broadcast runs as for a local line. A request then sends the
       socket eviction as above and proceeds with socket I. A link snoop
       answers from the broadcast's data as from EB_M, else RSP_SNP_RESP I.

Two linked slices are reset together, because each holds the other's snoops,
grants and CompAcks. After reset the link ports take no flit and return no
credit until both slices have finished initialization (``link_ready_i`` and
``link_ready_o`` both high). A slice reset alone leaves the remote home's
chains open for good and is not supported.

Decisions of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* SCU, a spare state encoding, records a unique socket under an SC entry, so
  the body codeword is unchanged.
* A row that takes home data sends ReadOnce first, even where the snoop data
  will usually replace it, so that no link read is ever sent after a decision.
* A unique request in socket S sends ReadUnique when the row needs data and
  Upgrade only when the entry names R precisely.
* The proxy never keeps O. Dirty data goes with the answer of SNP_SHARED or
  SNP_SHARED_FWD, and the answer of a forwarding snoop without dirty data
  carries no forward.
* The passing rule also lets a snoop pass an EvictClean and the forwarded
  requests, once every local part of the transaction is over.
* WriteClean takes opcode 15, so no REQ opcode value is out of range any
  longer, and its data uses DAT_EVICT_DATA. An agent going offline has its
  WriteClean refused, unlike its evictions.
* A StoreExcl that fails after its socket request keeps the new socket state.
* Link snoops use four reserved tracker entries in both builds.
* A stash offer arriving on LSNP is declined at once and logged.
* A local forwarding snoop that returns neither a forward nor data for a
  remote line ends the request with an error instead of a late link read.
* A link request carries the local request's class, and a back-invalidation's
  eviction class 0. A ReadExcl asks the socket for ReadShared.
* The link CompAck follows the local CompAck, or leaves at the first pass when
  none follows.
* The gateway reserve is a field of the link configuration (2 to 16, reset
  4), one of its entries is kept for the gateway's write-backs, and the
  link-snoop entries and the reserve count against the tracker with the class
  reservations.
* Map ranges are in 1 MiB units. The ready handshake (``link_ready_o``,
  ``link_ready_i``) opens both link ports after a joint reset.
* New error codes LINK_DISABLED, LINK_MAP, LINK_UNEXPECTED and LINK_ERR_RESP
  come from a new error source, the link unit.
* Evictions and WriteClean queued behind a miss that waits for a way or a
  back-invalidation entry are answered at once, for every agent, and a link-first
  transaction gives up its way when a passing link snoop writes the entry I.
  Together with the write-back entry of the gateway reserve, these keep socket
  evictions off the ways and back-invalidation entries of both slices.

The notes above were silent on the following points, which were decided when
the proxy was built.

* A link CompAck carries the proxy's slot in ``txn_id`` and the remote home's
  slot in ``slot``, with the local request's class in ``qos``.
* Snoop answers on LRSP out and LDAT out carry ``tgt`` 0, as do the CompAck
  and every data flit to the remote home. Only a forward to a remote
  requester names a target (``fwd_agent``).
* A miss of a remote line in a tag-lost set goes link first from socket I and
  broadcasts at the pass after the link answer. The order given under Errors
  and reset of the link (broadcast, socket eviction, then socket I) is not
  built, and the difference is a known issue (README, Known issues).
* A lookup that ends in a link request decides nothing, so it is counted in
  neither SF_HIT nor SF_MISS. The pass after the answer is counted when it
  decides.
* A retried gateway request is granted its credit ahead of a class candidate
  that has no room. A gateway grant never takes the write-back entry of the
  reserve.
* While the link is enabled, the REQ credits count only the tracker entries
  open to requests, that is every entry but the four link-snoop entries. The
  gateway reserve counts as open, because its resends need credits too.
* The DAT_EVICT_DATA flits of a socket eviction, from a transaction or a
  back-invalidation, carry ``tgt`` 0, the proxy's slot in ``txn_id`` and
  state I. Forwarded write and operand data are sent the same way.

Retry and errors
----------------

* When the request's QoS class cannot get a tracker entry, the home answers
  RSP_RETRY_ACK (``tgt`` = ``src``, ``txn_id``, ``qos``) and admits nothing.
  A class reservation is room only as far as free entries back it. After a
  commit that raises it, or that enables the link, while other transactions
  hold the entries, requests of the class are retried until entries free for
  the raise, at the latest until those transactions have closed, whatever the
  gateway sends. The gateway keeps its own reserve meanwhile (register notes,
  Address map and link).
  Later it sends RSP_CREDIT_GRANT (``tgt``, ``qos``) to the agents it retried in
  that class, in round-robin order, each time with an entry reserved. The agent
  resends one retried request of that class with ``allow_retry`` clear, which
  is admitted unless it is refused as offline (below). A resend with
  ``allow_retry`` clear and no grant outstanding is malformed.
* A resend consumes one grant of its class, whether it is admitted or refused
  with an error.
* Grants go on while the agent's offline operation runs. A resent eviction is
  admitted, and any other resend is refused as offline.
* When the offline operation completes, every grant that the agent has not
  used is reclaimed and its entry returns to the class. Every request of the
  agent still waiting for a grant then gets a grant that reserves no entry,
  and its resend is refused as offline (ERR_REQ_OFFLINE). This way every
  request of the agent gets an answer.
* A resend of an agent whose offline operation has completed is refused as
  offline, also when its grant was reclaimed. An agent brought online again
  gets its next grant only after the reclaim.
* An agent kept in the snoop set after a tag loss (Tag-lost sets) is treated
  as while its offline operation ran, also after the completion. Its grants go
  on, none is reclaimed, a resent eviction is admitted, and any other resend
  is refused as offline.
* A request from an agent that is offline gets RSP_COMP with err set and is
  logged (ERR_REQ_OFFLINE). While the agent's offline operation runs, its
  EvictClean and EvictDirty are still accepted and served normally.
* A malformed request gets RSP_COMP with err set and is logged
  (ERR_REQ_MALFORMED). A request is malformed when

  - its atomic operation is out of range,
  - it is a misaligned atomic,
  - it has an unexpected ``allow_retry`` clear,
  - it has ``stash`` set and is not a WriteUniqueFull, WriteUniquePtl,
    StashOnceShared or StashOnceUnique,
  - it is a StashOnceShared or StashOnceUnique with ``stash`` clear,
  - or it has ``stash`` set and a ``stash_tgt`` at or above the build's number
    of agents (64, Small 16).

  Nothing else in the stash fields is malformed. ``stash_tgt`` is ignored when
  ``stash`` is clear, and a target that is the requester, offline or not
  enabled for stashing drops the stash (Stash drops). A stash request that is
  malformed by its stash fields is refused as malformed also when its agent is
  offline.
* A memory read error sets ``err`` on the DAT_COMP_DATA or DAT_ATOMIC_RESULT of
  that transaction when the data sent, or the old line of an atomic, came from
  that read. Snoop data that replaced it clears the error. The state change
  happens as without the error.

Reconfiguration seen by agents
------------------------------

* Agent offline. From the commit on, the agent's new requests other than
  evictions get RSP_COMP with err set, and its monitor is cleared. Its retried
  requests still get credit grants (Retry and errors). The home then
  waits until every admitted transaction of the agent has completed, evictions
  and writes included, and only then starts the offline sweep. The sweep sends the
  agent SNP_CLEAN_INVALID for every line whose entry covers it.
* The offline operation completes when the sweep has passed every set, every
  back-invalidation that was in flight when the sweep passed its last set has
  freed (victims and drains included, not only those the sweep caused), and no
  transaction of the agent is left. The agent then holds nothing. A victim
  back-invalidation allocated before the sweep reached its set may still be
  snooping the agent, and without this wait the agent could be retired while it
  holds a dirty line.
* Evictions are accepted until the operation completes, and refused with an
  error after that. An eviction that arrives after the operation has completed
  lost nothing, because the sweep already took its line from the EB.
* Agent offline with a tag lost in flight (Tag-lost sets). The operation
  completes as above, but the agent may still hold lines of a tag-lost set,
  and it goes on seeing what it saw while the operation ran until it is
  brought online again or the slice is reset. It is snooped like any other
  agent (broadcasts included), its EvictClean and EvictDirty are served, its
  other requests get RSP_COMP with err set, and its retried requests still get
  RSP_CREDIT_GRANT. Its grants are not reclaimed, and a resent eviction is
  admitted.
* Agent offline after a tag loss. The commit is rejected, so the agent sees
  nothing and stays online.
* Agent online. The agent must hold nothing. Its requests are accepted and it
  is snooped from the commit on. An agent that was kept in the snoop set after
  a tag loss may still hold lines of a tag-lost set when it comes back. That is
  allowed, because it is then in the same position as any online agent that
  held such a line when the tag was lost.
* Way disable. A line held in the drained way keeps its holders when its entry
  moves to a free way of its set, and agents see nothing. Where its set has no
  free way, its holders see SNP_CLEAN_INVALID, and requests to the line wait for
  the back-invalidation and then miss. Which lines move depends on the
  occupancy of their sets, so the order and the outcome (moved or
  back-invalidated) of any one line are free.
* Way enable, migratory mode and threshold, class reservations. Nothing is
  seen at the agent ports apart from timing and retry behaviour.
* Stash enable. A stash admitted from the second cycle after the commit on
  uses the new bit of its target, and one admitted earlier keeps the old bit.
  At the ports, a stash whose REQ flit is taken after the commit cycle uses the
  new bit, and one taken in the commit cycle or before uses whichever bit its
  admission saw, so a test must leave the outcome free for it.
* Stash target taken offline. From the commit on, a stash to the agent whose
  first pass has not yet happened is dropped (Errors and reconfiguration
  during a stash). The offline operation does not wait for stashes to the
  agent as transactions of the agent, but its sweep waits for the way that
  such a stash holds.

Model checking
--------------

Three Murphi models are checked with rumur by ``make model``, which fails on
any error and on a run of one model past 300 s. The times are wall-clock
figures of one run of ``make model JOBS=2`` on commit 28a55a2, on a shared
8-core machine where the one-minute load average fell from 49 to 13 during the
run. The whole run took 247 s, building included. An earlier run on commit
4aa6e37, whose models differ only in a comment, took 576 s at a load average
between 59 and 80, with 194 s for the message model, 234 s for the pipe model
and 86 s for the link model. An earlier version of the message model once ran
past 300 s at a load average near 65, and the target failed, so the times
depend strongly on the load.

.. list-table::
   :header-rows: 1
   :widths: 20 40 14 10 16

   * - Model
     - Size
     - States
     - Time
     - Result
   * - fb_protocol.m
     - 3 agents, 2 lines, one SF way, at most 4 requests per run, an
       offline commit or a retry counting as one, at most one stash,
       counting as two
     - 565,506
     - 120 s
     - no error
   * - fb_sf_pipe.m
     - P0, PA and P1 to P7, 2 ways, 3 lines in one set and 1 in another set of
       the same bank, at most 2 transactions open, line A a read or a stash,
       and a drain run without stashes that empties way 1 of both sets with 2
       lines in the first set
     - 1,477,027
     - 69 s
     - no error
   * - fb_link.m
     - 2 local agents, a one-way SF and the socket state, a remote home with 1
       agent, 1 line, at most 7 requests per run, a victim counting as one
     - 1,572,846
     - 19 s
     - no error

Message model
~~~~~~~~~~~~~

The model (``model/fb_protocol.m``) has three agents and two lines that share
one SF way, so every allocation victimizes the other line. The sharers are a
precise vector. Agents load, store, write silently in E, evict, write back
with WriteClean and stash at any time. One request per run may be retried, one
may be a stash, and one agent may be taken offline once per run and brought
online again when none of its requests is outstanding.

WriteClean and the early answers of write-backs added 29,514 states. Before
them the model had 535,992 states and took 52 s in one run of ``make model
JOBS=2`` on commit 97be513 at a load average below 3. With them, a run of the
same model with two threads outside ``make model`` a few minutes later took
56 s, at a load average that was not recorded.

* Requests covered: ReadShared, ReadUnique, Upgrade, EvictClean, EvictDirty,
  WriteClean (sent from M or O) and CleanInvalid (sent from any state, so the
  requester may be snooped), the
  write stash (WriteUniqueFull with ``stash`` set, sent from I), StashOnceShared
  and StashOnceUnique (sent from any state). A stash may name any of the three
  agents as T. The home follows the tables above, with victim
  back-invalidation and the offline sweep.
* Stashing. The first pass drops a stash whose target is the requester or not
  online, and a StashOnce whose entry names T. A kept stash allocates on a miss
  with the victim rules of a read. The offer leaves from the offer pass, a home
  step of its own that follows the first pass once every snoop response of the
  first pass is in. A first pass that sent no snoop is followed by the offer
  pass in a later step as well, never in its own. T accepts or declines freely
  within the agent rules, and the answer pass follows. An offer to a target
  that is no longer snoopable is taken as a decline inside the home. The
  writer's data reaches the home before the offer, between the offer and T's
  answer, or after the answer, and the home holds it until the answer. A write
  stash whose target is its own requester is served as the plain
  WriteUniqueFull, so the model covers the plain write that way.
* WriteClean. The agent keeps its line while the request is open and answers
  snoops from its current state. The home answers RSP_COMP_DBID only when the
  entry names R as owner, writes an SD entry to SC with R as a sharer and
  leaves a UX entry as it is. Every other case gets RSP_COMP and changes
  nothing. On RSP_COMP_DBID the agent sends its line, with the byte enables
  set in M or O and clear otherwise, and goes M to E or O to S in the same
  step. It may then write the line again before the data reaches the home. A
  WriteClean of an agent that is offline or being taken offline is refused,
  and the agent keeps its line for the sweep. An open WriteClean makes the agent decline a
  stash offer, as any pending request does.
* Early answers. While the head of a line's chain is a miss that allocates and
  cannot take the way (the way is busy, or the victim line's back-invalidation
  entry is still taken), every EvictClean, EvictDirty and WriteClean behind it
  is answered RSP_COMP and leaves the chain. A head that waits for its own
  line's back-invalidation does not count, because that back-invalidation's
  snoops may still be on their way to the evicting agents.
* Channels. Each channel holds at most one message per agent and line, and the
  slots are delivered in any order. The model asserts that a slot is free
  whenever a message is sent, which also checks that the protocol never puts two
  messages of one channel for one agent and line in flight. A request is
  admitted in the step that sends it, because the REQ port order is the
  admission order.
* Retry. A new request that is not refused may get RSP_RETRY_ACK instead of
  being admitted. The home later sends RSP_CREDIT_GRANT whatever the mode of
  the agent, and the agent resends at once. Tracker capacity is not modelled,
  so the grant may come at any time, and the resend is admitted or refused as
  offline by the same rules as a new request.
* Bounds. At most 4 requests per run and 3 outstanding at once. The offline
  commit and the retry each spend one of the 4, so a run with both holds at
  most 2 requests. A run holds at most one stash, which spends two. A run with
  a stash therefore holds at most two other requests, and one with an offline
  commit or a retry. With both, the stash is the only request and the one
  retried. With stashes and no limit on them, the model passed 8,400,000
  states in 600 s with two threads and was stopped. With one stash per run
  that spent one request, it passed 4,440,000 states in 600 s and was stopped.
  Before these cuts the model had no retry, 1,771,198 states
  and took up to 289 s on a loaded machine, close to the limit. With a retry
  that spent no request it had 1,202,775 states and took 252 s with three
  threads. A run with 5 requests went past 300 s and was not completed.
* Data. Each copy, buffer, message and the memory carry a bit that says whether
  they hold the latest written value. A write clears the bit everywhere else.
* Properties. Single writer or multiple readers, at most one O copy, inclusion
  (every valid copy or dirty EB is named by the entry, has a snoop on its way,
  or is an EB whose eviction answer is on its way), every copy in M or O is the
  entry's owner (or has a snoop, or the RSP_COMP_DBID of its WriteClean, on its
  way), every cached copy, dirty EB, data message and stash write data held at
  the home holds the latest value, memory holds it when no dirty copy exists,
  an offline agent holds nothing, and a message that a state does not expect
  fails an assertion at the agent or at the home. WriteClean data in flight
  may be older than the latest value only while its writer holds the line in
  M or EB_M, because the writer may write again once the data has left.
* Offer pass. The transaction of a kept stash cannot complete before its
  offer pass, so the progress check below also shows that every kept stash
  reaches it. Write data may reach the home before the offer. A copy that
  raised an error on such data failed after 10,339 states, so that order is
  reached. The copy was run outside ``make model`` and not kept.
* Progress. Every rule apart from the end-of-run rule consumes a message,
  advances a transaction or spends a request, so the state graph has no cycle.
  The model is run with stuck-state detection, and no state other than the quiet
  end of a run is stuck, so every admitted request completes in a bounded
  number of steps. A retried request that never got its grant would leave a
  stuck state, because an agent with a request outstanding is not brought
  online again, so every request is also answered.

We checked the reach of the new rules with a copy of the model with cover
statements, run outside ``make model`` with two threads and not kept. It
reached RSP_COMP_DBID from UX and from SD with and without other sharers, and
RSP_COMP for a miss, for an entry that does not name R and for one that names
R as a sharer only (after a StashOnceShared snooped R). Victim and forwarding
snoops met an open WriteClean, a WriteClean was refused as offline and one was
retried, and the writer wrote in E while its data was in flight. Each of
EvictClean, EvictDirty and WriteClean was answered early. The copy did not
reach these cases:

* RSP_COMP_DBID to a writer that is no longer in M or O, so the data with
  clear byte enables is never sent. The entry names R as owner only while R
  is in M or O, and no snoop reaches R between the RSP_COMP_DBID and its data.
  Only a link snoop or a tag-lost set can cause the clear byte enables, and
  the message model has neither.
* A write in M while a WriteClean is open. The model lets an agent write in M
  only while memory holds the latest value, which never held during an open
  WriteClean. A second write by the only dirty copy changes no state of the
  model.
* An early answer to a request other than the first behind the head, and one
  given while the victim line's back-invalidation entry is taken. Both need
  more than 4 requests.

The early answers add no state. The model of commit 1e6e480, without them,
also has 565,506 states (two threads, 174 s at a load average near 50,
outside ``make model``). The rule only adds transitions, so the two state sets
are equal, and every state that an early answer reaches is also reached when
the stale write-back is admitted ahead of the miss. The rule is therefore safe
within the bounds. What it is for, a socket eviction that never waits for a
way or a back-invalidation entry of two linked slices (Forwarding to a remote
socket's home node, Progress), needs two slices and is not modelled.

The model leaves out ReadOnce, WriteUniquePtl, CleanShared, ReadExcl,
StoreExcl, atomics, migratory detection, coarse sharer groups, SA entries,
tag-lost sets, way drain and enable sweeps, QoS classes, tracker capacity, the
reclaim of grants, link credits and every error other than offline refusal.
Their rows were worked through by reading only. The cuts also leave out every
run in which an offline operation or a retry meets a fourth request, for
example an offline sweep that starts while three agents hold copies of a line
and a fourth request is in flight. Runs with neither keep all 4 requests.

Of stashing, the model also leaves out the stash enable mask, the drops of SA
entries and tag-lost sets at either pass, monitors and migratory fields, and
memory read errors. A partial write stash differs from a
full one only in how the slot gathers the old line before the merge. The model
has one data bit per copy and takes a memory read in no step, so a partial
stash would behave exactly as a full one in it, and the order of the memory
fill and the write data is left to the directed tests. A target whose enable
bit is clear is dropped at the first pass just as a target that is the
requester is. The cuts leave out every run with two stashes on one line or on
two lines, and every run in which a stash meets three other requests.

Two stash cases are never reached. No offer is due to a target that is no
longer snoopable, because the first pass drops a stash to a target that is
being taken offline and the offline sweep waits for the stash's way. No target
holds the line when its offer arrives, because the entry names every holder
precisely, a StashOnce is dropped when the entry names T, and a write stash
snoops T before its offer. We checked this with a copy of the model with cover
statements, run outside ``make model`` with two threads and not kept. It
reached every other stash case: each drop, each grant, accepts and declines
before and after the write data, an accept by a target committed offline after
the first pass, and a StashOnceShared whose owner answered from its EB. This
copy, and the copies of the next paragraph, were run before the offer pass
became a step of its own and were not repeated.

To confirm that the cut model still finds the faults in the findings below, we
ran copies of it (not kept) with one rule removed each: the wait for older
back-invalidations, the busy-way hold of the sweep, the four rules that the
findings name, grants to an agent after its offline commit, and the offline
refusal of a resend. Each copy failed within 29 s, run with three threads on
the loaded machine.

Bite checks
~~~~~~~~~~~

``make model-bites`` builds copies of the models, each with one rule taken out
by a sed script in ``model/bites``. These scripts are deliberate test bugs.
The scripts named in ``PIPE_BITES`` in ``model/model.mk`` apply to the pipe
model, the scripts named ``link_*`` to the link model and the others to the
message model. Every copy must fail, and the
target fails when a script changes nothing, when a copy passes and when a copy
runs past 300 s. Each copy runs with one thread, so that the search stays
breadth-first and reports its shortest trace, which is kept in
``build/model/bite_<name>.log``. The figures
below are from one run of ``make model-bites JOBS=2`` on commit 4aa6e37, in
964 s of wall-clock time for all thirteen scripts, building included. The
one-minute load average read during the run was between 69 and 90.

.. list-table::
   :header-rows: 1
   :widths: 24 38 24 14

   * - Script
     - Rule taken out
     - Failed check
     - States
   * - stash_offer_early
     - The offer waits for every other snoop answer of the transaction. The
       copy sends it in the first-pass step, before the offer pass.
     - assertion that one snoop per agent and line is in flight
     - 63,501
   * - stash_offline_target
     - The first pass drops a stash whose target is not online.
     - offline agent holds nothing
     - 213,170
   * - stash_shared_e_as_sharer
     - A StashOnceShared that grants E writes UX with owner T. The copy writes
       SC with T as a sharer.
     - a dirty copy is the owner
     - 84,689
   * - stash_offer_stale (pipe model)
     - A stash offers only from its offer pass. The copy offers from a first
       pass that misses and then owes no offer pass, as the rule was before
       the offer pass.
     - no stale or replayed pass carries an offer
     - 155,110
   * - write_clean_keep_dirty
     - On RSP_COMP_DBID a WriteClean writer goes M to E or O to S. The copy
       keeps M or O.
     - a dirty copy is the owner
     - 461,946
   * - write_clean_owner_to_e
     - The copy takes a WriteClean writer from O to E, as from M.
     - single writer or multiple readers
     - 461,074
   * - early_answer_own_back_inv
     - Write-backs behind a miss are answered early only while the miss waits
       for a way or a back-invalidation entry. The copy answers them also
       while it waits for its own line's back-invalidation.
     - memory is the latest when no dirty copy exists
     - 265,573
   * - link_first
     - A lookup that needs the link sends only its link request and decides
       nothing. The copy takes the Upgrade row at the lookup, grants it and
       sends the socket's Upgrade alongside.
     - socket state covers local copies
     - 57,180
   * - link_grant_cap
     - The link grant caps the requester's grant, and the entry is written
       from what was granted. The copy grants and writes the local row (E and
       UX on a miss) whatever the socket got.
     - single writer or multiple readers
     - 14,387
   * - link_snoop_pool
     - The proxy sinks LSNP into link-snoop entries of its own. The copy takes
       a link snoop only while no transaction of its line is open, as if link
       snoops waited for the tracker entries of requests.
     - deadlock
     - 39,928
   * - link_monitor_clear
     - Every local monitor on the line is cleared when the socket state goes
       to I. The copy leaves them armed.
     - armed monitor saw no other write
     - 85,620
   * - link_pass_evict_clean
     - A link snoop passes its line's own EvictClean. The copy lets it pass
       only a WriteClean or EvictDirty, as the architecture notes had it.
     - deadlock
     - 131,306
   * - link_store_excl_recheck
     - A StoreExcl checks its monitor again at the first pass after its link
       answer. The copy checks it at the lookup only.
     - socket state covers local copies
     - 982,843

Each new copy failed as expected. In ``write_clean_keep_dirty`` the owner
in O of an SD entry with a sharer kept O after its WriteClean data, while the
entry became SC. In ``write_clean_owner_to_e`` the same writer went to E
beside that sharer. In ``early_answer_own_back_inv`` an agent evicted a dirty
line behind a ReadShared whose line had just been taken as a victim. The
eviction was answered while the victim's snoop was still on its way, so the
agent freed its dirty EB and no copy of the latest data was left. The
copy ``stash_shared_e_as_sharer`` now fails earlier, by the new property that
a dirty copy is the owner, because its target writes in E under an SC entry.

Two more copies did not fail, so they are not kept in ``model/bites``, where
every copy must fail. Each ran with one thread outside ``make model-bites``,
on the model of commit 9a26bb6 at a load average between 30 and 70.

* A home that answers RSP_COMP_DBID to a WriteClean whenever the entry names
  R, owner or not (565,506 states, no error, 125 s). An entry that names the
  writer only as a sharer is left by a crossing snoop that took the writer to
  S, and the writer then sends its line with every byte enable clear, so
  memory is not written. In the model the owner check of the home row only
  saves the data transfer, and the agent's byte enable rule keeps memory
  right. The property that a dirty copy is the owner shows that no writer in
  M or O is named as a sharer only.
* A writer that keeps M instead of going to E (570,582 states, no error,
  114 s). The UX entry still names it as owner, so the only cost is a later
  write-back of clean data. Only the O case breaks the entry, and
  ``write_clean_keep_dirty`` covers it.

In the copy ``link_store_excl_recheck`` a passing SNP_UNIQUE cleared the
monitor and left the socket I while the StoreExcl waited for ReadOnce data,
and the copy then granted E with the socket in I. The copy
``link_snoop_pool`` shows the proxy's half of the circular wait
between two linked slices: a link snoop that is held waits for a transaction
that waits for the remote home, which waits for the snoop's answer. The other
half, and the gateway's reserved tracker entries, need two slices and are not
modelled.

Pipe model
~~~~~~~~~~

The model (``model/fb_sf_pipe.m``) runs one bank of one pipe cycle by cycle,
through P0, PA and P1 to P7. A read chosen at P0 is sampled from the SRAM at the
end of PA, and a result loaded at P5 is written at the end of P6. Lookups hit
(and change the entry and the PLRU bit) or allocate with victim selection,
completion passes change the entry of a held way, transactions end at any time
between cycles, and a lookup replays as the architecture says. The stall and
bypasses are exactly those of the architecture notes:

* P0 chooses nothing in a cycle in which P5 loads the bank.
* The P3-entry bypass, taken while the operation is in P2, takes the set from
  the youngest older operation on it in P4 (its result), P5, P6 or P7, which
  are the operations two to five cycles ahead. The P4-entry bypass takes the
  result of the operation one cycle ahead.
* The victim exclusion is built at P3 from the busy mask, from the ways that
  the operations two to four cycles ahead touch (seen at P2), and from the ways
  that the operation one cycle ahead touches (through its P4 result). P4 picks
  from it. The busy mask shows a first pass from the cycle after its P4, so it
  covers the operations three and more cycles ahead.

Sweep operations are the third kind of operation. One is in the pipe at a time,
and it may enter in any cycle in which nothing else is issued, which covers
every sweep share. They drain way 1, which is left out of allocation from the
start of the run but still hits. At P4 a sweep operation moves a valid entry of
way 1 into way 0 when way 0 is free, or else takes the line out of the SF as a
victim does. Both writes go through P5 to P7 and the bypasses like any other
result. Way 1 is pending while it is in the busy mask or an older operation on
the set one to four cycles ahead hits, allocates or victimizes it, and way 0 is
free only under the same exclusion. The sweep walks both sets and revisits a set
until a visit leaves no valid entry in way 1, and the drain is then complete.

The request being admitted is a source of its own. Its lookup can take P0 in any
cycle in which nothing else is chosen, and the model picks the tracker's verdict
freely. A line that already has an open transaction is never clear, and any
other line can be clear or not, which stands for a match with a
back-invalidation entry or a P5 victim that the model does not keep. A lookup
that is not clear is dropped in PA and leaves no trace. One that is clear goes
on exactly as a lookup from the issue port.

The tracker's victim compare is modelled as a mark on the transaction. When
the operation at P4 takes a line out of the SF, as a victim or by a drain, the
transaction of that line is marked if its lookup has been chosen and has not
reached P4, including a lookup chosen at P0 in the same cycle. A marked lookup
comes back stale. The pipe writes its result as that of a plain miss, because
the pipe does not see the mark, but the transaction does not take the way and
looks up again. A read carries nothing from one lookup to the next, so the
model closes it and lets any later lookup of the line stand for the next one,
as it does after a replay. Before the mark was added, a stale pass of a read
stood as a first pass and held its way.

Line A may be a stash in the empty start. A stash stays open after a stale or
replayed pass and looks up again from the issue port. Its first pass sends no
offer. A first pass that stands leaves the offer due, and the stash's next
completion pass is its offer pass, which carries the offer. The stash can
complete only after it, with or without one more completion pass for the
answer. The copy of the bite stash_offer_stale (Bite checks) differs from the
model only in where the offer leaves, so its trace is also a run of the model,
in which the stash's stale pass carries no offer. The stale stash pass is
therefore reached.

Nothing in the model writes an entry I, so a move needs a start of its own.
Runs from the empty start never drain. The drain run starts with D in way 1 of
set 0, C in way 1 of set 1, way 0 of both sets invalid and the way disable
committed, and line B stays idle in it. In copies with one start each (run
outside ``make model`` and not kept, before stale passes and stashes were
added), the empty start reached 603,317 states and the drain run 479,700.

* At P4 every operation's view of its set, ways and PLRU bit, must equal a
  sequential reference of all older operations in issue order.
* At P4 every lookup must belong to the open transaction of its line, which
  waits for its first pass. An admitted lookup that went on although it was
  not clear fails here.
* No line is in two ways, a held way keeps its line, no victim, move or drain
  takes a way that a transaction holds, P0 chooses no read while P5 loads the
  bank, and the SRAM equals the reference whenever no operation is between P0
  and P6.
* The value of each line is also followed in operation order apart from the
  ways, and every entry must hold the value of its line. A move must therefore
  carry the value, and a line leaves the SF only as a victim or by a drain.
* A lookup whose line is in its set must hit the way that holds it, which
  covers a lookup one to five cycles behind a move. A completion pass must
  find its line in the way that its transaction holds.
* No lookup allocates way 1 in the drain run, and no entry of way 1 is valid
  once the drain is complete. From every state of the drain run the drain can
  still complete (a rumur liveness property).
* A stash that waits to look up again after a stale or replayed pass has made
  no offer, so no stale pass carries one, and a stash makes at most one offer.

The model undefines every register field that no later cycle reads. These are
the fields that a stage's own work no longer needs, the P7 history when the
operation entering P2 will not take it, the read data of an operation entering
P2 that takes its set from a bypass, and the touched ways of P5 and P6 when no
operation on the set is in P1 or P2 to exclude them.

The hit vector is formed at P3 from the data the lookup entered with, so a
lookup one cycle behind a move still names way 1 there. The model lets the
P4-entry bypass carry the move into the hit vector, so that the lookup hits the
new way as Back-invalidation and sweeps in the architecture notes requires. A
pipe that replayed such a lookup would be safe but would fail this check. The
RTL was not read for this model, so the integration tests must show which of
the two it does.

At most two transactions are open at once (``MaxActive``). Before stale passes
and stashes were added, we tried larger runs on copies of the model with three
threads, outside ``make model``, and kept none of them:

* With no limit, the empty start alone passed 7,660,000 states and was stopped
  at 600 s. The drain run alone took 375 s for 1,692,196 states, most of it in
  the liveness check.
* With a limit of three, the empty start alone took 167 s for 3,972,197 states
  at a load average near 10.
* Counting only transactions with an operation ahead of P5, the empty start
  passed 2,170,000 states in 165 s and was stopped.
* With the limit of two and line B active in the drain run, that run passed
  1,300,000 states in 81 s and was stopped.

With the pipe that had no PA and P7, a run with the way disable committed at
any point did not fit in the time limit, and it was not tried again.

The limit leaves out every case with three transactions open. From the empty
start a lookup therefore always finds a way that no other transaction holds or
excludes, so the victim exclusion of lookups and the replay of a lookup with
no candidate are reached only in the drain run, where way 1 is out of
allocation. The exclusion copies below failed there.

The model also leaves out ECC, initialization, the offline and initialization
sweeps, the UX preference in victim selection, more than two ways and more than
one bank. With one bank, every load at P5 holds P0, so the model never shows
that a read of another bank goes ahead, and the write data registers that the
banks share are not modelled. The pin registers themselves are not modelled
either, only the end of PA as the read and the end of P6 as the write. It
leaves out the tracker's victim compare, the back-invalidation request sent
from P5 and its check against the free entries, the replay of a lookup whose
line has a back-invalidation entry, and the exclusive monitors. Of the
admission it leaves out the hazard compare itself, the tracker's free flag,
``admit_taken_o`` and the return of a clear request that was not taken to the
issue port, which the model covers only because any idle line may issue at
any time. Of the drain it leaves out the back-invalidation of a drained entry
(the line simply leaves the SF at P4), the entries that are never moved
(offline cover, uncorrectable tag or body), the flag of a pending way and the
hold of the line's next request, the drain counters, more than one sweep
operation in the pipe, and a commit of the way disable while operations are in
flight, so a lookup that allocates way 1 just before the commit is not covered.
These are checked only by the unit and top-level tests.

Of stale passes and stashes, the model leaves out the replay at P2 of a lookup
whose line already has a back-invalidation entry. A marked lookup that was at
P0 or PA when the victim was chosen therefore comes back stale in the model,
where the pipe replays it. Either way its pass does not stand and sends no
offer. A lookup chosen one cycle after the victim is not marked in the model
and stands as a plain miss, where the tracker marks it and the pipe replays it
at P2. Only line A stashes, and only from the empty start, so no stash meets a
drain and no two stashes are open at once. With stashes on every line, a copy
of the model passed 3,270,000 states in 439 s with two threads and was
stopped. With stashes on A in both starts, a copy took 451 s for 1,858,633
states. Both ran outside ``make model`` at a load average between 50 and 140
and were not kept. The model has no agents and no snoops, so an offer pass may
follow a first pass that stood at any later cycle. It leaves out the drops of
a stash at either pass, the old line of a partial write stash and T's answer.
The offer and answer passes change the entry as any other completion pass
does.

The free-way exclusion is not exercised. Way 0 is invalid only until its first
allocation, and every way that an older operation touches is valid, so the
bypassed view already shows it taken. A copy of this model without the
exclusion, before stale passes and stashes were added, passed with the same
1,083,017 states as the model then had. Because no lookup allocates way 1 in
the drain run, the pending rule is exercised only for a way 1 that is busy or
that an older operation hits.

To confirm that the checks bite, we ran copies of this model (not kept) with
one rule removed each, on three threads each, before stale passes and stashes
were added. The table gives the check that failed first and the states
reached. Every copy failed within 2 s apart from the liveness copy, which must
explore the whole state space first and failed after 127 s.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Rule removed
     - Failed check, and the case
     - States
   * - P7 in the P3-entry bypass
     - view at P4, two lookups on set 0 five cycles apart
     - 7,763
   * - P6 in the P3-entry bypass
     - view at P4, two lookups on set 0 four cycles apart
     - 2,202
   * - the stall
     - the P0 assertion against the P5 load
     - 466
   * - the stall and that assertion
     - view at P4, a completion pass six cycles behind its own lookup
     - 14,973
   * - the drop in PA (a lookup that is not clear goes on)
     - first pass at P4 of a line with no transaction waiting, an admitted
       lookup of C one cycle behind a lookup of B
     - 6,434
   * - the P4-entry bypass
     - view at P4, two lookups on set 0 one cycle apart
     - 2,705
   * - the exclusion of the operation one cycle ahead
     - a sweep moves way 1 while a transaction holds it
     - 5,809
   * - the exclusion of the operation two cycles ahead
     - the same
     - 8,672
   * - the exclusion of the operations two to four cycles ahead
     - the same
     - 9,125
   * - the exclusion of the operation one cycle ahead, for lookups only
     - a lookup victimizes a held way (drain run)
     - 43,419
   * - the exclusion of the operation two cycles ahead, for lookups only
     - the same
     - 40,890
   * - the pending rule on way 1
     - a sweep moves way 1 while a transaction holds it
     - 5,387
   * - the pending rule's exclusion of the operation one cycle ahead
     - the same
     - 7,486
   * - the move carried into the hit vector
     - a lookup misses a line that its set holds
     - 5,921
   * - the report of the last set (the drain never completes)
     - liveness
     - 1,276,401
   * - the P3-entry bypass taken in P2, read instead as a mux in the P3 cycle
       over P4 to P7
     - view at P4, two lookups on set 0 five cycles apart
     - 2,181

A copy without the exclusion of the operations three and four cycles ahead (P5
and P6 seen at P2) passed with 1,055,399 states, also before stale passes and
stashes were added. In this model the busy mask already covers those
operations when they belong to a transaction, and a way that a sweep operation
touches is held by no transaction, so that part of the exclusion is never
needed here.

Link model
~~~~~~~~~~

The model (``model/fb_link.m``) has one remote line. On the proxy side it has
two local agents, a one-way SF and the socket state of the line. On the other
side it has the remote home of the line, with one agent of its own, a precise
directory of the socket (the link agent id) and of that agent, and its memory.
Both homes follow the tables of this document, and the proxy follows the
section Forwarding to a remote socket's home node.

* Local requests: ReadShared, ReadExcl and ReadUnique from I, Upgrade from S
  or O, StoreExcl from I, S or O, EvictClean, EvictDirty, WriteClean from M
  or O, and silent writes in E. A StoreExcl is sent only while the agent's
  monitor is armed, so every StoreExcl tests a live pair. It checks the
  monitor at the lookup and again at the first pass after its link answer.
  The remote agent sends ReadShared, ReadUnique and ReadOnce from I,
  EvictClean, EvictDirty and WriteClean, and writes silently in E.
* Link first. A lookup that needs the link sends only its link request
  (ReadShared, ReadUnique, Upgrade or ReadOnce, chosen by the table of Link
  first) and decides nothing. Once the answer is in, the first pass runs the
  row on the entry as it stands, caps the grant by the socket state and writes
  the entry from the grant. When the entry then needs a link request that the
  answer does not satisfy, the pass sends it and decides nothing again.
* Memory operations. Dirty data that a transaction collects goes to the remote
  home by WriteClean while the socket keeps the line, and by the socket's
  EvictDirty when the pass leaves the entry I. A pass that leaves the entry I
  with clean data sends EvictClean. The socket state goes to I, and every
  monitor on the line is cleared, at that pass.
* Victims. The SF victim of another line's allocation is a proxy step of its
  own, taken at most once per run while no transaction holds the way and no
  link snoop is looking up the line. It back-invalidates every holder and sends
  the socket's eviction.
* Link snoops. The remote home sends SNP_SHARED, SNP_CLEAN_SHARED and
  SNP_UNIQUE to the socket, and snoops the socket for its own ReadUnique when it
  names it. The proxy sinks LSNP into a queue of one entry, which covers the one
  snoop the remote home can have open here. A link snoop passes a transaction
  that waits for its link answer, or one whose only open item is its own
  WriteClean, EvictClean or EvictDirty, and it then answers from the slot.
  Otherwise it waits.
* Link enable. The link starts disabled and is committed enabled once, at any
  step. A local request before the commit gets an error response.
* Channels and the remote home. Each channel holds at most one message per
  agent, and the model asserts that a slot is free whenever a message is sent.
  A link request is admitted at the remote home as it is sent. The remote home
  serves one request at a time in arrival order, snoops without forwarding and
  sends the data itself once every answer is in.
* Bounds. At most 7 requests per run over the three agents, the victim
  counting as one. The link enable spends none.
* Properties. Single writer or multiple readers over the three caches, at most
  one O copy, inclusion at the proxy, a remote directory that covers the
  socket whenever a local agent holds the line (unique whenever a local agent
  holds E, M or O) and covers its own agent, a socket state that covers every
  local copy, every copy, dirty EB and data message holding the latest value,
  remote memory holding it when no dirty copy exists, and no write by another
  agent between the data of a ReadExcl and a successful StoreExcl or the end
  of the monitor (a ghost bit per agent). The model is run with stuck-state
  detection as the message model is, so a state in which requests are
  outstanding and no rule is enabled fails.

Two exceptions apply to the value check of messages. Write data and the data
of a SNP_CLEAN_SHARED answer may be older than a dirty copy that the sender
kept and wrote again, or that the socket still holds. ReadOnce data is a
snapshot and is not checked in flight. Where a passing link snoop has made
ReadOnce data stale, the proxy never grants it, because the pass after the
answer sends a new link request, and the copy invariants check this.

In the run of ``make model JOBS=2`` above, the link model passed with 1,572,846
states and 4,946,125 rules fired in 49 s. Before StoreExcl was added, it
passed with 2,238,488 states in 45 s with 8 requests per run, outside ``make
model``, and we kept 7 for margin on a loaded machine. A copy of commit
c482825 with cover statements, run outside ``make model`` with two threads and
not kept, reached each of these cases: a link snoop passing a link-first
transaction, a WriteClean, an EvictClean and an EvictDirty, a snoop answered
from the slot, a second link request after an answer, an Upgrade answered with
and without data, a ReadOnce, a victim's EvictDirty, a refusal while the link
is disabled, the remote home snooping the socket for its own ReadUnique, a
link SNP_CLEAN_SHARED collecting dirty data, a monitor cleared as the socket
went to I, and a StoreExcl failing at the lookup, failing at the pass after
its link answer, and succeeding with and without the link.

With the passing rule of the architecture notes, which names only WriteClean
and EvictDirty, the model deadlocked. Local agent a1 got the line by ReadExcl
(socket unique, entry SC), evicted it clean, and the pass sent the socket's
EvictClean. The remote agent's ReadShared had reached the remote home first,
so the remote home snooped the socket, the snoop waited at the proxy behind
the EvictClean, and the EvictClean waited at the remote home behind the
ReadShared. The protocol notes let a snoop pass an EvictClean as well, which
the model follows, and the bite check ``link_pass_evict_clean`` keeps the
case. It also becomes a directed two-slice test.

The model leaves out a second line (so a victim chosen by a real allocation,
and the set conflicts of that choice), forwarding snoops on the link and
forwards to remote requesters, ReadOnce, CleanShared, CleanInvalid,
WriteUniqueFull, WriteUniquePtl and atomics of local agents and their
forwarding to the remote home, stashing, retry and credits on both sides,
every error other than the refusal while the link is disabled, SA entries and
tag-lost sets, way drains, sweeps and offline agents, the other direction (the
slice as home of the other socket's requests through the gateway, with its
reserved tracker entries), more than one link snoop queued, and the joint
reset. The remote home has no SF victims of its own. The agent rules let an
agent write its line in M while its WriteClean is open, and the model lets an
agent write only from E, which gives the same values because a second write in
M changes no other copy.

Findings
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Counterexample
     - Rule adopted
     - Directed case
   * - An agent's offline operation completed while a victim back-invalidation
       allocated before the sweep was still snooping it, so the agent could be
       retired holding the line.
     - The offline operation also waits for every back-invalidation in flight
       when the sweep passes its last set (Reconfiguration seen by agents).
     - model_offline_victim_snoop
   * - Read as a mux in the P3 cycle, the P3-entry bypass misses an operation
       on the same set four cycles ahead.
     - The bypass into the P3 register is taken in the P2 cycle, and the P4-entry
       bypass in the P3 cycle (architecture notes, SF pipe).
     - model_pipe_bypass_distance4
   * - An agent's offline sweep passed a way that another agent's CleanInvalid
       had just written I, while that CleanInvalid still had a snoop on its way
       to the agent. The offline operation completed with the agent holding the
       line.
     - A transaction holds its way until it completes, and the sweep leaves a
       busy way pending even when it is invalid (Sweeps).
     - model_offline_cleaninvalid_snoop
   * - A requester that got E by a unique forward wrote before the old dirty
       data reached the home.
     - Memory may hold older data while the line is held dirty (Data and
       grants). This was a property of the model, not a protocol fault.
     - none
   * - A sweep operation one cycle behind a lookup that hit the draining way
       moved the entry at P4. The busy mask did not yet show the lookup's
       first pass, so its transaction held the old way while the line sat in
       the free way. With the held-way checks taken out, the completion pass
       later wrote the old way and the line's value was lost.
     - The draining way stays pending while it is in the busy mask or an older
       operation on the set one to four cycles ahead hits, allocates or
       victimizes it, like the free way (architecture notes, Back-invalidation
       and sweeps).
     - top_drain_move_busy_race, not yet written
   * - Copies of the model with one rule removed: the sweep started at the
       commit, evictions refused from the commit, an Upgrade served as one on
       any hit, the requester of a CleanInvalid left out of its snoops.
     - Confirms the rules for the offline start, for evictions during offline,
       for Upgrade and for snooping the requester.
     - model_offline_install, model_offline_evict,
       model_upgrade_after_invalidation, model_clean_invalid_requester
   * - Bite checks of stashing (``make model-bites``). With the offer sent at
       the first pass, a write stash to the owner of a UX entry sends it
       SNP_UNIQUE and the offer at once. Without the drop, a StashOnceShared
       admitted before its target's offline commit and looked up after the
       sweep passed the set grants the target E, and the offline operation
       completes with the target holding the line. With an E grant recorded
       as SC, the target writes silently and a later ReadShared gets old data
       from memory.
     - Confirms that the offer waits for every other answer, that a first
       pass after the target's offline commit drops the stash, and that an E
       grant of StashOnceShared is recorded as UX with owner T (Cache
       stashing).
     - model_stash_offer_early, model_stash_offline_target,
       model_stash_shared_e_as_sharer
   * - Bite check of the pipe model (``make model-bites``, stash_offer_stale).
       Set 0 holds A in way 0 and B in way 1, and neither is held. A lookup of
       D is chosen, and the lookup of a stash of A two cycles behind it. D takes
       way 0 as its victim at P4 while the lookup of A is in P2. The lookup of
       A takes the set from D's result through the P3-entry bypass, misses and
       allocates way 1, and the tracker drops the pass as stale. With the
       offer sent at the first pass of a miss, that stale pass has already
       offered when the stash looks up again.
     - No first pass sends an offer. Every kept stash offers from its offer
       pass, after the lookup that stands (Cache stashing, Offer and answer).
     - model_stash_stale_pass, not yet written
   * - A copy of the model that sends an agent no credit grant after its
       offline commit stops with a retried request of that agent never
       answered.
     - Grants go on during the offline operation, and after it every waiting
       request of the agent gets a grant that reserves no entry (Retry and
       errors).
     - model_offline_retried_request
