Slice interface
===============

The slice (``fb_home_slice``) has one clock, one reset, six agent channel ports,
an AXI4 master toward memory, an APB4 slave for configuration, a per-way power
handshake, one interrupt and a link port toward the other socket (Link port).
Every port is synchronous to ``clk_i``. The
protocol that runs over the agent channels is given in the protocol notes, and
this document covers what is seen at the pins.

Widths below are for the Large build, with the Small build in parentheses where
it differs. The flit types are the default values of the type parameters
``req_flit_t``, ``snp_flit_t``, ``rsp_flit_t`` and ``dat_flit_t``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 14 52

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk_i``
     - in
     - 1
     - Slice clock, about 384 MHz.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset.
   * - ``req_valid_i``, ``req_flit_i``
     - in
     - 1, 80 (78)
     - REQ channel from the fabric.
   * - ``req_credit_o``
     - out
     - 1
     - REQ credit return, one credit per cycle asserted.
   * - ``snp_valid_o``, ``snp_flit_o``
     - out
     - 1, 73 (69)
     - SNP channel to the fabric.
   * - ``snp_credit_i``
     - in
     - 1
     - SNP credit return from the fabric.
   * - ``rsp_out_valid_o``, ``rsp_out_flit_o``
     - out
     - 1, 40 (36)
     - RSP channel to the fabric.
   * - ``rsp_out_credit_i``
     - in
     - 1
     - RSP out credit return.
   * - ``rsp_in_valid_i``, ``rsp_in_flit_i``
     - in
     - 1, 40 (36)
     - RSP channel from the fabric.
   * - ``rsp_in_credit_o``
     - out
     - 1
     - RSP in credit return.
   * - ``dat_in_valid_i``, ``dat_in_flit_i``
     - in
     - 1, 326 (322)
     - DAT channel from the fabric.
   * - ``dat_in_credit_o``
     - out
     - 1
     - DAT in credit return.
   * - ``dat_out_valid_o``, ``dat_out_flit_o``
     - out
     - 1, 326 (322)
     - DAT channel to the fabric.
   * - ``dat_out_credit_i``
     - in
     - 1
     - DAT out credit return.
   * - ``m_axi_*``
     - in, out
     - 
     - AXI4 master, ports listed under AXI4 master.
   * - ``psel_i`` to ``pslverr_o``
     - in, out
     - 
     - APB4 slave, ports listed under APB4 slave.
   * - ``way_drained_o``
     - out
     - 16 (8)
     - Way is drained and may be powered down.
   * - ``way_power_good_i``
     - in
     - 16 (8)
     - Way SRAMs are powered and usable.
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, see the register map.

Clock and reset
---------------

``rst_ni`` is asserted asynchronously and released through a two-flop
synchronizer. Reset ends at the second rising edge of ``clk_i`` at which
``rst_ni`` is high, and the cycle that starts at that edge is the first cycle
after reset.

The slice has one clock domain, so a reset always resets the whole slice,
APB and AXI included. Reset clears all control state. The SF contents, the data
buffer and every transaction in flight are lost, so the agents, the fabric and
the memory controller's outstanding transactions must be reset with the slice.
While reset is asserted, and in the first cycle after it, every valid and credit
output is low and ``irq_o`` is low. No port accepts a transfer in reset. Credit
returns and valid flits that arrive while the slice is in reset are ignored.

After reset the slice initializes the SF. It writes every entry of every enabled
way invalid and clears the replacement state, all banks in parallel, in 256
cycles and one more for the last write to reach the SRAMs. During initialization no agent channel accepts a flit, because no input
credit has been returned yet. The configuration after reset is the default of
``fb_cfg_t`` (every way enabled, every agent online, migratory mode off with
threshold 2, no class reservations, sweep share 3, speculation on, every agent
enabled as a stash target).

From the first cycle after reset:

* APB accesses are accepted and complete normally.
* Output credit returns (``snp_credit_i``, ``rsp_out_credit_i``,
  ``dat_out_credit_i``) are counted.
* ``way_drained_o`` is zero.

Agent channels
--------------

Credits
~~~~~~~

Each channel is one valid bit and one flit per cycle, with a one-bit credit
return in the opposite direction. A sender may send one flit for each credit it
holds, and each cycle with the credit bit asserted returns one credit.

* Input channels. After initialization the slice returns ``ReqCredits`` (8) on
  REQ in, ``RspInCredits`` (8) on RSP in and ``DatInCredits`` (8) on DAT in, one
  per cycle, the first no earlier than the cycle after initialization ends.
  After that it returns one credit for each flit it has consumed. On REQ in it
  withholds a credit while the flits that the link can still carry, together
  with those queued in the slice, would not each find a free tracker entry
  (entries reserved for credit grants count as free). A full tracker therefore
  holds requests in the fabric rather than answering them with retries. A flit
  that arrives without a credit is dropped and logged as ERR_CREDIT_OVERRUN.
* DAT in is checked flit by flit as it arrives. A flit is unexpected when

  - its opcode is not DAT_WRITE_DATA, DAT_EVICT_DATA, DAT_SNP_RESP_DATA or
    DAT_ATOMIC_DATA, or its ``slot`` is 112 (64) or more,
  - it is DAT_SNP_RESP_DATA and its slot has no snoop response outstanding,
  - it is DAT_WRITE_DATA, DAT_EVICT_DATA or DAT_ATOMIC_DATA and its slot has
    not sent RSP_COMP_DBID for a WriteUnique, EvictDirty or atomic request
    respectively, or already has both flits of that data,
  - or its ``flit_idx`` repeats a flit of the line that the slot is taking.

  An unexpected flit is dropped before it reaches the data buffer, its credit
  is returned, and it is logged as ERR_UNEXPECTED_MSG with its ``src`` and the
  interrupt. A single flit of a message is checked like any other.
* Output channels. The slice starts with no credits and counts the credits the
  fabric returns, at most ``OutCreditMax`` (15) per channel. The fabric must not
  return more than that. The slice never sends a flit without a credit.
* RSP in and DAT in are consumed at one flit per cycle without depending on any
  other channel. REQ in may be held back only by withheld credits and retry.
* The fabric and the agents sink SNP, RSP out and DAT out without condition, and
  return their credits without depending on any slice input.

Flit fields
~~~~~~~~~~~

Fields are listed from the most significant end of each packed struct. The
REQ and SNP tables give the bit positions in the flit.

.. list-table:: REQ flit (``fb_req_flit_t``)
   :header-rows: 1
   :widths: 16 10 16 58

   * - Field
     - Width
     - Bits
     - Content
   * - ``opcode``
     - 4
     - [79:76] ([77:74])
     - ``req_op_e``, values 0 to 15.
   * - ``src``
     - 6 (4)
     - [75:70] ([73:70])
     - Requesting agent.
   * - ``txn_id``
     - 8
     - [69:62]
     - Agent's transaction id, returned in every answer.
   * - ``addr``
     - 48
     - [61:14]
     - Physical byte address. Bits [47:6] are the line. Bits [5:0] are used
       only by Atomic.
   * - ``qos``
     - 2
     - [13:12]
     - QoS class, used for admission and retry.
   * - ``allow_retry``
     - 1
     - [11]
     - Set on a first send, clear on a resend after RSP_CREDIT_GRANT.
   * - ``atomic_op``
     - 3
     - [10:8]
     - ``atomic_op_e`` for Atomic, values 0 to 6. Zero otherwise.
   * - ``atomic_dword``
     - 1
     - [7]
     - Atomic operand size, set for 64 bits. Zero otherwise.
   * - ``stash``
     - 1
     - [6]
     - Set on a write stash (WriteUniqueFull, WriteUniquePtl) and on every
       StashOnceShared and StashOnceUnique. Clear otherwise.
   * - ``stash_tgt``
     - 6
     - [5:0]
     - Stash target, below 64 (16) when ``stash`` is set. Ignored when
       ``stash`` is clear. Six bits in both builds.

.. list-table:: SNP flit (``fb_snp_flit_t``)
   :header-rows: 1
   :widths: 16 10 16 58

   * - Field
     - Width
     - Bits
     - Content
   * - ``opcode``
     - 4
     - [72:69] ([68:65])
     - ``snp_op_e``, values 0 to 8.
   * - ``tgt``
     - 6 (4)
     - [68:63] ([64:61])
     - Snooped agent, or the stash target of an offer.
   * - ``slot``
     - 7
     - [62:56] ([60:54])
     - Home slot to answer to, a tracker slot (below 96 (48)) or a
       back-invalidation slot (96 (48) and up). An offer carries the tracker
       slot of its stash's transaction, which is also the ``slot`` of the
       requester's RSP_COMP (StashOnce) or RSP_COMP_DBID (write stash).
   * - ``line``
     - 42
     - [55:14] ([53:12])
     - Line address.
   * - ``fwd_agent``
     - 6 (4)
     - [13:8] ([11:8])
     - Forwarding snoops only: the requester. Zero otherwise.
   * - ``fwd_txn_id``
     - 8
     - [7:0]
     - Forwarding snoops only: the requester's ``txn_id``. Zero otherwise.

.. list-table:: RSP flit (``fb_rsp_flit_t``), both directions
   :header-rows: 1
   :widths: 20 16 64

   * - Field
     - Width
     - Content
   * - ``opcode``
     - 4
     - ``rsp_op_e``.
   * - ``src``
     - 6 (4)
     - Responding agent on RSP in. Zero on RSP out.
   * - ``tgt``
     - 6 (4)
     - Agent addressed on RSP out. Ignored on RSP in.
   * - ``txn_id``
     - 8
     - RSP out: the request's ``txn_id``. RSP_COMP_ACK: the request's
       ``txn_id``, or for a stash grant the id of the accept.
       RSP_STASH_ACCEPT: the id under which the target takes the grant.
       Ignored on snoop responses and on RSP_STASH_DECLINE.
   * - ``slot``
     - 7
     - RSP out: the home slot (for CompAck) or the data buffer id
       (RSP_COMP_DBID). RSP in: the snoop's, the offer's or the grant's slot.
   * - ``state``
     - 3
     - Granted state, or the state kept after a snoop (``line_state_e``). I on
       the RSP_COMP of a StashOnce. Ignored on a stash answer.
   * - ``fwd_state``
     - 3
     - RSP_SNP_RESP_FWDED: the state passed to the requester. Else I.
   * - ``qos``
     - 2
     - RSP_RETRY_ACK and RSP_CREDIT_GRANT: the class. Else the request's
       class on RSP out, ignored on RSP in.
   * - ``err``
     - 1
     - RSP_COMP: the request was refused. Zero otherwise.

.. list-table:: DAT flit (``fb_dat_flit_t``), both directions
   :header-rows: 1
   :widths: 20 16 64

   * - Field
     - Width
     - Content
   * - ``opcode``
     - 3
     - ``dat_op_e``.
   * - ``src``
     - 6 (4)
     - Sending agent. Zero from the slice.
   * - ``tgt``
     - 6 (4)
     - Receiving agent on DAT out and on forwards. Ignored on DAT in.
   * - ``txn_id``
     - 8
     - DAT out: the request's ``txn_id``, or for a stash grant the ``txn_id``
       of the target's accept. Forward: ``fwd_txn_id``. Ignored on DAT in.
   * - ``slot``
     - 7
     - DAT out and forwards: the home slot for the CompAck. DAT in: the data
       buffer id or the snoop's slot.
   * - ``flit_idx``
     - 1
     - 0 for bytes 0 to 31 of the line, 1 for bytes 32 to 63. Flit 0 is sent
       first.
   * - ``state``
     - 3
     - DAT_COMP_DATA: granted state (M only for a write stash). DAT_SNP_RESP_DATA:
       state kept. Else I.
   * - ``fwd_state``
     - 3
     - DAT_SNP_RESP_DATA: state forwarded, or I. Else I.
   * - ``err``
     - 1
     - DAT out: memory read error on this line. Zero otherwise.
   * - ``be``
     - 32
     - Byte enables. All set for DAT_COMP_DATA and snoop data. Write,
       eviction and operand data carry their own.
   * - ``data``
     - 256
     - Data, byte 0 of the flit in bits [7:0].

The opcodes added for cache stashing take these values. Every other opcode
keeps its value.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Opcode
     - Value
     - Channel
   * - REQ_STASH_ONCE_SHARED
     - 13
     - REQ
   * - REQ_STASH_ONCE_UNIQUE
     - 14
     - REQ
   * - SNP_STASH_SHARED
     - 7
     - SNP
   * - SNP_STASH_UNIQUE
     - 8
     - SNP
   * - RSP_STASH_ACCEPT
     - 11
     - RSP in
   * - RSP_STASH_DECLINE
     - 12
     - RSP in

Messages at the ports
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Message
     - Port
     - Fields used
   * - Any request
     - REQ in
     - every field of the REQ flit
   * - Any snoop
     - SNP out
     - ``opcode``, ``tgt``, ``slot``, ``line``, and ``fwd_agent`` with
       ``fwd_txn_id`` for SNP_SHARED_FWD, SNP_UNIQUE_FWD and
       SNP_UNIQUE_FWD_CLEAN. A stash offer (SNP_STASH_SHARED,
       SNP_STASH_UNIQUE) uses ``opcode``, ``tgt``, ``slot`` and ``line``.
   * - RSP_COMP
     - RSP out
     - ``tgt``, ``txn_id``, ``slot``, ``state`` (Upgrade, StoreExcl), ``err``
   * - RSP_COMP_DBID
     - RSP out
     - ``tgt``, ``txn_id``, ``slot`` = data buffer id
   * - RSP_RETRY_ACK
     - RSP out
     - ``tgt`` = the request's ``src``, ``txn_id``, ``qos``
   * - RSP_CREDIT_GRANT
     - RSP out
     - ``tgt``, ``qos``
   * - RSP_EXCL_FAIL
     - RSP out
     - ``tgt``, ``txn_id``
   * - RSP_SNP_RESP
     - RSP in
     - ``src``, ``slot``, ``state``
   * - RSP_SNP_RESP_FWDED
     - RSP in
     - ``src``, ``slot``, ``state``, ``fwd_state``
   * - RSP_COMP_ACK
     - RSP in
     - ``src``, ``txn_id``, ``slot`` of the grant
   * - RSP_STASH_ACCEPT
     - RSP in
     - ``src``, ``txn_id`` for the grant, ``slot`` of the offer
   * - RSP_STASH_DECLINE
     - RSP in
     - ``src``, ``slot`` of the offer
   * - DAT_COMP_DATA
     - DAT out
     - ``tgt``, ``txn_id``, ``slot``, ``flit_idx``, ``state``, ``err``,
       ``be``, ``data``
   * - DAT_ATOMIC_RESULT
     - DAT out
     - ``tgt``, ``txn_id``, ``slot``, ``flit_idx``, ``err``, ``be``,
       ``data``
   * - DAT_WRITE_DATA, DAT_EVICT_DATA, DAT_ATOMIC_DATA
     - DAT in
     - ``src``, ``slot`` = data buffer id, ``flit_idx``, ``be``, ``data``
   * - DAT_SNP_RESP_DATA
     - DAT in
     - ``src``, ``slot`` of the snoop, ``flit_idx``, ``state``,
       ``fwd_state``, ``be``, ``data``

A stash grant is a DAT_COMP_DATA on DAT out with ``tgt`` the stash target. A
forwarded DAT_COMP_DATA travels from the owner to the requester through the
fabric and never appears at a slice port. Fields that a message does not use
are zero when the slice sends them and are ignored when it receives them.

AXI4 master
-----------

The slice is the only master of its lines toward the memory controller. Every
AXI4 port is present and has the same width in both builds.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Channel
     - Outputs (width)
     - Inputs (width)
   * - AW
     - ``m_axi_awid_o`` (8), ``m_axi_awaddr_o`` (48), ``m_axi_awlen_o`` (8),
       ``m_axi_awsize_o`` (3), ``m_axi_awburst_o`` (2), ``m_axi_awlock_o`` (1),
       ``m_axi_awcache_o`` (4), ``m_axi_awprot_o`` (3), ``m_axi_awqos_o`` (4),
       ``m_axi_awvalid_o`` (1)
     - ``m_axi_awready_i`` (1)
   * - W
     - ``m_axi_wdata_o`` (256), ``m_axi_wstrb_o`` (32), ``m_axi_wlast_o`` (1),
       ``m_axi_wvalid_o`` (1)
     - ``m_axi_wready_i`` (1)
   * - B
     - ``m_axi_bready_o`` (1)
     - ``m_axi_bid_i`` (8), ``m_axi_bresp_i`` (2), ``m_axi_bvalid_i`` (1)
   * - AR
     - ``m_axi_arid_o`` (8), ``m_axi_araddr_o`` (48), ``m_axi_arlen_o`` (8),
       ``m_axi_arsize_o`` (3), ``m_axi_arburst_o`` (2), ``m_axi_arlock_o`` (1),
       ``m_axi_arcache_o`` (4), ``m_axi_arprot_o`` (3), ``m_axi_arqos_o`` (4),
       ``m_axi_arvalid_o`` (1)
     - ``m_axi_arready_i`` (1)
   * - R
     - ``m_axi_rready_o`` (1)
     - ``m_axi_rid_i`` (8), ``m_axi_rdata_i`` (256), ``m_axi_rresp_i`` (2),
       ``m_axi_rlast_i`` (1), ``m_axi_rvalid_i`` (1)

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Data width
     - 256 bits, strobes 32 bits.
   * - Address
     - 48 bits, the line address shifted left by 6.
   * - Bursts
     - Every read and write is one 64-byte line: ``AxLEN`` 1 (two beats),
       ``AxSIZE`` 5, ``AxBURST`` INCR.
   * - Read id
     - The tracker slot of the transaction (0 to 95, Small 0 to 47).
   * - Write id
     - The write-table index (0 to 127).
   * - ``AxLOCK``, ``AxCACHE``, ``AxPROT``, ``AxQOS``
     - Constant 0, 4'b0011, 3'b000 and 0.
   * - ``WSTRB``
     - The byte enables the line arrived with in the data buffer. Memory data,
       merged lines and atomic results are written with every strobe set.
   * - ``RREADY``, ``BREADY``
     - Always high after reset.

Ordering and errors:

* A read is issued for one slot at a time. A read can be cancelled before it is
  issued. The data of a cancelled read that was already issued is taken and
  dropped.
* No read and no second write to a line is issued while a write to that line
  has not received its B response. A read that follows a write therefore always
  returns the written data.
* Reads and writes to different lines are in free order. R responses may return
  in any order across ids, and the slice accepts them.
* An RRESP error (SLVERR or DECERR) on either beat sets ``err`` on the data sent
  to the requester, unless snoop data replaced the read's data, and is logged
  as ERR_AXI_READ once per read, also when both beats fail. No byte of a failed read is ever written to memory
  (protocol notes, Far atomics and Cache stashing). A BRESP error is logged as
  ERR_AXI_WRITE and raises the interrupt. No agent is told.

APB4 slave
----------

The APB4 slave has a 12-bit address and 32-bit data.

.. list-table::
   :header-rows: 1
   :widths: 26 8 14 52

   * - Port
     - Dir
     - Width
     - Function
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - Select, enable and write.
   * - ``paddr_i``
     - in
     - 12
     - Byte address.
   * - ``pwdata_i``
     - in
     - 32
     - Write data.
   * - ``pstrb_i``
     - in
     - 4
     - Write strobes.
   * - ``pprot_i``
     - in
     - 3
     - Ignored.
   * - ``prdata_o``
     - out
     - 32
     - Read data.
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1 each
     - Ready and error.

The slave answers every access with exactly one wait state, so ``pready_o`` is
low in the first cycle of the access phase and high in the second.
``prdata_o``, ``pready_o`` and ``pslverr_o`` are driven from registers, and no
slice input reaches them without one. ``pslverr_o`` is set for an unmapped address or a write to a
read-only register. ``pprot_i`` is ignored and ``pstrb_i`` selects the bytes
written. The slave is usable from the first cycle after reset, including during
SF initialization.

A register acts in the first cycle of the access phase. A write takes effect
there, and a read returns the value the register held in that cycle.

.. include:: registers.rst

Way power
---------

Each SF way has its own SRAM macros, which a power controller may switch off
once the slice reports the way drained.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Behaviour
   * - Way disable committed
     - The way stops allocating at once and still hits until it is drained.
       ``way_drained_o`` for the way is set when its drain sweep and the
       back-invalidations it caused are done.
   * - Drained way
     - The slice never selects the way's SRAMs and ignores their contents.
       ``way_power_good_i`` for the way is ignored.
   * - Way enable committed
     - ``way_drained_o`` for the way is cleared. The slice waits until
       ``way_power_good_i`` for the way is high, then runs the initialization
       sweep. The way hits and allocates only after that sweep is done.

``way_power_good_i`` must stay high for every way that is not drained. At reset
the slice treats every way as powered and enabled.

Interrupt
---------

``irq_o`` is a level output, high while any enabled interrupt status bit is set.
Its sources and their clearing are given in the register map.

Link port
---------

The link port is on ``fb_home_slice``, behind the link unit (architecture
notes, Link unit). The address map and the link configuration registers are
those of register map version 4, and the link enable can be committed. Until
it is, a request for a remote line is refused.

The link port connects the slice to the home node slice of the same index in
the other socket, the remote home, for lines that the address map makes
remote. Toward the remote home the slice is one agent with the link agent id,
and the remote home's requests for this slice's lines come in on the agent
channels from the gateway agent. The protocol over the link is given in the
protocol notes (Forwarding to a remote socket's home node). In a two-slice
system the link port of each slice is wired to the agent channels of the
other, as the channels of the gateway agent.

.. list-table::
   :header-rows: 1
   :widths: 30 8 14 48

   * - Port
     - Dir
     - Width
     - Function
   * - ``lreq_valid_o``, ``lreq_flit_o``
     - out
     - 1, 80 (78)
     - LREQ, link requests to the remote home.
   * - ``lreq_credit_i``
     - in
     - 1
     - LREQ credit return.
   * - ``lsnp_valid_i``, ``lsnp_flit_i``
     - in
     - 1, 73 (69)
     - LSNP, snoops from the remote home.
   * - ``lsnp_credit_o``
     - out
     - 1
     - LSNP credit return.
   * - ``lrsp_out_valid_o``, ``lrsp_out_flit_o``
     - out
     - 1, 40 (36)
     - LRSP out, snoop answers and CompAck.
   * - ``lrsp_out_credit_i``
     - in
     - 1
     - LRSP out credit return.
   * - ``lrsp_in_valid_i``, ``lrsp_in_flit_i``
     - in
     - 1, 40 (36)
     - LRSP in, completions, data buffer ids, retry and credit grants.
   * - ``lrsp_in_credit_o``
     - out
     - 1
     - LRSP in credit return.
   * - ``ldat_out_valid_o``, ``ldat_out_flit_o``
     - out
     - 1, 326 (322)
     - LDAT out, eviction, write, operand and snoop data, and forwards to
       remote requesters.
   * - ``ldat_out_credit_i``
     - in
     - 1
     - LDAT out credit return.
   * - ``ldat_in_valid_i``, ``ldat_in_flit_i``
     - in
     - 1, 326 (322)
     - LDAT in, grants, forwarded data and atomic results.
   * - ``ldat_in_credit_o``
     - out
     - 1
     - LDAT in credit return.
   * - ``link_ready_o``
     - out
     - 1
     - This slice has finished initialization since reset.
   * - ``link_ready_i``
     - in
     - 1
     - The remote home has finished initialization since reset.

The link flits are the agent-side types ``req_flit_t``, ``snp_flit_t``,
``rsp_flit_t`` and ``dat_flit_t``, so both ends of a link use the same type
parameters. Both slices of a link must be of the same build.

Link credits
~~~~~~~~~~~~

Credits work as on the agent channels (Agent channels, Credits), with these
differences.

* No link input takes a flit and no credit is returned until ``link_ready_o``
  and ``link_ready_i`` are both high and the link is enabled. Output credits
  are counted from the first cycle after reset.
* LSNP has a queue of 112 entries (Small 64), and the slice returns that many
  credits, so the sender of LSNP must be able to count that many. In a system
  this is the fabric, and the remote home's own SNP credits (at most
  ``OutCreditMax``) stay between it and the fabric. LSNP, LRSP in and LDAT in
  are sunk without condition, one flit per cycle each, and never wait for
  another channel, a tracker entry or a credit of an output.
* LRSP in and LDAT in return 8 credits each at start, as RSP in and DAT in do.
  An LRSP in credit comes back for every flit taken. An LDAT in credit comes
  back once the slice has written its flit into the data buffer or dropped
  it, so the return can lag the flit by several cycles while memory read data
  has the data buffer's banks.
* A link flit without a credit is dropped and logged as CREDIT_OVERRUN.
* LREQ out is held only by its credits. A refused link request waits in its
  entry for a credit grant of its class.

Link orders
~~~~~~~~~~~

* The slice has at most one link request outstanding per line. Link requests
  of different lines leave in free order.
* A link CompAck follows the local requester's CompAck, and goes on LRSP out
  in no fixed order with snoop answers of other lines.
* The two flits of a link data message are sent in order. Data messages of
  different slots are in free order, on LDAT out as on LDAT in.
* A forward to a remote requester on LDAT out and the snoop answer on LRSP out
  or LDAT out are in free order.
* Link snoops of one line are answered in the order they were taken. Snoops of
  different lines are answered in free order.
* A link snoop may arrive before or after the grant data of a link request of
  its line, and the slice handles either order (protocol notes, Passing rule).

Address map and link configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Setting
     - Meaning
   * - Map ranges 0 to 7
     - Base, size and enable of each range, in 1 MiB units. A line is remote
       when its address lies in an enabled range. Overlapping ranges are
       allowed.
   * - Link agent id
     - The agent id of this slice at the remote home, in ``src`` of every
       link request and answer.
   * - Gateway id
     - The agent of this slice whose requests come from the remote home.
   * - Gateway reserve
     - Tracker entries reserved for the gateway's requests, 2 to 16. One of
       them takes only the gateway's EvictClean, EvictDirty and WriteClean.
   * - Link enable
     - Remote lines are forwarded. While clear, a request for a remote line
       gets an error response.
   * - Lock
     - Set by the commit that enables the link, cleared only by reset. While
       it is set the settings above cannot be written.

The map decode acts on requests admitted from the second cycle after the
commit on, as the other admission settings do. The link-snoop entries (four)
and the gateway reserve are taken from the tracker while the link is enabled,
and a commit whose class reservations, gateway reserve and link-snoop entries
add up to more than the tracker entries is rejected. The registers are in the
register map under Address map and link.

Link errors
~~~~~~~~~~~

Link events reach the error log from a new source 8, the link unit, with
codes LINK_DISABLED, LINK_MAP, LINK_UNEXPECTED and LINK_ERR_RESP, and set the
ERROR interrupt. Link requests by type, link snoops and the summed latency of
link reads are counted in new performance counters.

Where requests meet
-------------------

Same line
~~~~~~~~~

* Requests to one line are served one at a time, in the order their REQ flits
  were taken from the port. A request waits while an earlier transaction on the
  line is in flight, and while a back-invalidation of the line is in flight.
* A transaction on a line closes only when all its snoop responses are in, all
  its data is sent, its CompAck has arrived (where one is due), all its memory
  reads are back and both W beats of its writes are accepted.
* A request taken in the same cycle in which the SF chooses its line as a
  victim waits for that back-invalidation and then misses.
* A retried request has no place in the line's order. Its resend is ordered by
  the cycle in which the resend is taken.
* Snoop and request crossings of one agent on one line have the outcomes listed
  in the protocol notes under Crossings.

Same set, same bank, same resource
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Requests to different lines are in free order, whether or not they share a
  set, a bank or a pipe. They may complete in any order.
* A line in the same set may be chosen as a victim while another line of the
  set has a transaction in flight. A way held by a transaction in flight is
  never chosen.
* Tracker entries per QoS class follow the class reservations. The order in
  which retried agents of one class get credit grants is round-robin, and the
  order between classes is free.
* Snoops of different transactions may be interleaved on SNP out. A broadcast
  takes one flit per agent and one cycle per flit.
* The order of DAT out flits of different transactions is free. The two flits of
  one line are sent in order, not always back to back.
* The order of RSP out messages of different transactions is free.
* Tracker entries of closed transactions are freed in free order, at most one
  per cycle. An entry may be freed while its last RSP out message still waits
  for a credit, because the slice keeps its own copy of that message.

Configuration
~~~~~~~~~~~~~

* A commit while another commit is in flight is rejected, reported in the
  status register and changes nothing. It is not queued.
* A commit of an invalid configuration (no enabled way, class reservations
  above the tracker size, threshold 0) is rejected the same way.
* A commit that takes an agent offline is rejected the same way from the cycle
  after an ECC_TAG_UNCORR event reaches the configuration block, until reset
  (STATUS.REJECT_TAG_LOST).
* An agent offline commit refuses the agent's new requests other than
  evictions that reach the head of the REQ queue from the second cycle after
  the commit on. Requests admitted before it finish
  normally.
* The agent's retried requests get RSP_CREDIT_GRANT in their turn while its
  offline operation runs. A resend that arrives while the agent holds a grant
  of its class consumes the grant, whether it is admitted (an eviction before
  the operation completes) or refused with err set.
* The grants that the agent still holds when its offline operation completes
  are reclaimed within ``NumAgents + TrkEntries + 2`` cycles of the
  completion (162 cycles in the Large build and 66 in the Small build). From
  then on the class has every entry back that those grants reserved.
* After the completion, each request of the agent still waiting for a grant
  gets RSP_CREDIT_GRANT without an entry reserved, and its resend gets
  RSP_COMP with err set (ERR_REQ_OFFLINE). These grants do not wait for room
  in the class.
* An agent brought online again gets no grant until its old grants have been
  reclaimed.
* Requests never fail or are retried because of a way commit. They only see
  the capacity change.
* A stash enable change applies to stashes admitted from the second cycle
  after the commit on. A stash whose REQ flit is taken after the commit cycle
  uses the new bit, and for one taken in the commit cycle or before, the old or
  the new bit may apply.
* An agent offline operation that completes while any set has been marked
  tag-lost since reset is reported as not shown empty (STATUS.OFFLINE_TAG_LOST,
  a fatal OFFLINE_TAG_LOST error event with the agent's id, and the ERROR
  interrupt). The agent may still hold lines of a tag-lost set. It is
  therefore still snooped, broadcasts included, and its EvictClean and
  EvictDirty are still served until it is brought online again or the slice is
  reset. Its other requests get RSP_COMP with err set. Its retried requests
  still get RSP_CREDIT_GRANT with an entry reserved, and its grants are not
  reclaimed.

Cache stashing
~~~~~~~~~~~~~~

A stash is one transaction on its line, from admission until T has declined or
has sent its CompAck after the grant. The outcomes below follow from that and
from the protocol notes (Cache stashing, Crossings).

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - A stash meets
     - Outcome
   * - A later request to the line, from any agent, T and the stash's own
       requester included
     - Waits in the line's chain and is served after the stash completes,
       against the entry the stash left (UX with owner T after an accepted
       write stash, StashOnceUnique or StashOnceShared miss, I after a decline
       of one of those, T added after an accepted StashOnceShared on a hit, and
       the entry as it was otherwise).
   * - An earlier request to the line, T's included
     - Served first. The stash then decides on the entry that request left. A
       StashOnce that then finds T named precisely is dropped, and a write
       stash snoops T and offers it the line again.
   * - T's own request for the line, sent before the offer arrives and not yet
       served
     - T declines. Its request waits behind the stash.
   * - T's EvictClean or EvictDirty of the line, pending when a snoop of the
       stash or the offer arrives
     - T answers the snoop from its EB and declines the offer. The eviction is
       then served after the stash and finds no entry naming T as owner, so it
       gets RSP_COMP without data (in a tag-lost set possibly RSP_COMP_DBID,
       answered with clear byte enables).
   * - Another holder's eviction of the line, pending when the stash's snoop
       arrives
     - As any crossing of a snoop and an eviction. The eviction is served after
       the stash.
   * - Snoops of the line
     - While the stash is open the only snoops of its line are its own: the
       snoops of the first pass, then the offer. T has at most one of them
       outstanding at a time. No back-invalidation of the line starts.
   * - A back-invalidation of the line in flight at admission, or a victim
       choice of the line before the stash's first pass
     - The stash waits for the back-invalidation and then misses.
   * - A victim choice in the stash's set after its first pass
     - The stash's way is busy and is never chosen. Other ways may be.
   * - A way drain or an offline sweep that reaches the stash's way
     - The way stays pending until the stash completes, and the line's next
       request waits for the sweep operation of the set. A way that a declined
       stash has written I counts as drained at once.
   * - A commit that takes T offline
     - A stash whose first pass comes after the commit is dropped. One whose
       first pass came before goes on, T answers its offer, and T's offline
       sweep removes T's copy after the stash completes. Which of the two
       happens to a stash whose first pass is near the commit is free.
   * - A commit that takes the requester offline
     - The stash completes normally, like any admitted request.
   * - An offer that ``fb_snoop`` finds for a target that is no longer
       snoopable
     - Not sent. The slot takes a decline at once.
   * - An uncorrectable body error on the stash's entry
     - The SA rules for a busy way apply. An offer not yet sent is dropped,
       one already sent goes on, and the broadcast after the stash's
       completion collects T's copy, M data included.
   * - An uncorrectable tag error on the stash's way
     - An offer not yet sent is dropped, one already sent goes on, and the
       tag-lost rules cover T's copy.
   * - Reset
     - Every stash in flight is lost, with the rest of the slice state.

Orders that are free within one stash:

* The RSP_COMP of a StashOnce, or the RSP_COMP_DBID of a WriteUniqueFull stash
  that misses, and the offer. The response leaves at the first pass and the
  offer at the offer pass, which may follow at once.
* The writer's DAT_WRITE_DATA flits and T's answer. T's DAT_COMP_DATA follows
  both the accept and the last piece of the line, which for a write stash is
  the second write data flit.
* A memory read of the stash and its offer or T's answer.
* T's DAT_COMP_DATA and every message to the requester.

Errors in one cycle
~~~~~~~~~~~~~~~~~~~

Each unit passes one error event a cycle to the error log. fb_snoop, fb_mem_if
and each fb_sf_pipe also pass the number of further events they found in the
same cycle. The error log keeps at most one event and adds every other event of
the cycle, those further events included, to the overflow count of ERR_STATUS,
so no event of these units is lost without a trace. fb_req_ingress and
fb_tracker pass no such number, and the events of theirs that are not counted
are given below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Order of its events in one cycle, first reported
   * - fb_req_ingress
     - A refused request (REQ_OFFLINE or REQ_MALFORMED), then a REQ flit
       without a credit. The overrun waits in a one-entry slot until a cycle
       without a refusal. A second overrun that arrives while the first still
       waits behind a refusal replaces it, and the replaced one is not counted.
   * - fb_tracker
     - An unexpected CompAck, memory read completion or memory write
       completion, as one UNEXPECTED_MSG event (with the agent's id for a
       CompAck). Further ones in the same cycle are not counted.
   * - fb_snoop
     - RSP flit without a credit, then an unexpected RSP flit (a stash answer
       included), then unexpected snoop data.
   * - fb_mem_if
     - BRESP error, then RRESP error.
   * - fb_sf_pipe
     - One event for each way of the set with an error, of its most severe
       kind: uncorrectable tag, then uncorrectable body, then corrected, the
       lowest way first within a kind. All ways of a set can count, so the
       further-event field holds up to 15 (7 in the Small build).
   * - fb_databuf
     - A DAT in flit without a credit, or an unexpected DAT in flit. One flit
       arrives a cycle, so there is at most one event.
   * - fb_cfg
     - OFFLINE_TAG_LOST events, one agent a cycle, lowest id first.

Between units, the source with the lowest number in the register map goes
first, and fb_cfg comes after every unit.
