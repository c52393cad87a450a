// REQ channel credits, decode, admission and retry with credit grant.
module fb_req_ingress
  import fb_pkg::*;
#(
  parameter type req_flit_t = fb_req_flit_t,
  parameter type rsp_flit_t = fb_rsp_flit_t
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  fb_cfg_t cfg_i,
  input  logic init_done_i,  // SF initialized, credits may be returned
  input  agent_mask_t agent_evict_ok_i,  // evictions still accepted (online or going offline)

  // REQ channel
  input  logic req_valid_i,
  input  req_flit_t req_flit_i,
  output logic req_credit_o,

  // Admission to the tracker, taken while trk_free_i is high
  input  logic trk_free_i,  // tracker can allocate an entry this cycle
  output logic admit_valid_o,
  output req_info_t admit_req_o,
  output admit_mark_t admit_mark_o,  // kept by the entry, returned on release_mark_i
  input  logic release_valid_i,  // a tracker entry was freed
  input  class_t release_class_i,
  input  admit_mark_t release_mark_i,

  // Retry, credit grant and error responses, merged into RSP out by the tracker
  output logic rsp_valid_o,
  output rsp_flit_t rsp_flit_o,
  input  logic rsp_ready_i,

  // Reservation status, high from the second cycle after cfg_i shows a commit while a raised
  // class reserve is not yet backed by free entries
  output logic reserve_raise_o,

  output err_event_t err_o,
  output err_event_t link_err_o,  // refusals of remote lines, error source 8
  output perf_vec_t perf_o
);

  localparam int unsigned ReqCreditW = $clog2(ReqCredits + 1);
  localparam int unsigned RetryCountW = TxnW + 1;  // every transaction id of one agent can be retried
  localparam int unsigned OccupancyW = TrkCountW + 1;
  localparam int unsigned ReserveSumW = TrkCountW + ClassW;
  localparam int unsigned HeldSumW = ReserveSumW + 1;  // class reserves, gateway reserve, link snoops

  typedef logic [ReqCreditW-1:0] req_credit_t;
  typedef logic [RetryCountW-1:0] retry_count_t;
  typedef logic [OccupancyW-1:0] occupancy_t;
  typedef logic [ReserveSumW-1:0] reserve_sum_t;
  typedef logic [HeldSumW-1:0] held_sum_t;

  // ==========================================================================
  // CONFIGURATION
  // ==========================================================================

  // The agent masks and the class reserves are taken a cycle late, from flops, so that no
  // configuration input reaches the admission or response outputs. A change therefore applies
  // to requests at the head from the second cycle after it.
  agent_mask_t online_q;
  agent_mask_t evict_ok_q;
  occupancy_t [NumClasses-1:0] reserve_q;  // class reserves as committed
  reserve_sum_t shared_size_q;  // entries outside every committed reserve
  reserve_sum_t gateway_size_q;  // shared entries open to a gateway request, committed reserves
  reserve_sum_t writeback_size_q;  // shared entries open to a gateway write-back, committed reserves
  occupancy_t request_entries_q;  // tracker entries open to requests
  logic link_q;
  agent_t gateway_q;
  agent_mask_t gateway_mask_q;  // the gateway agent while the link is enabled
  logic init_done_q;
  reserve_sum_t reserve_sum;

  always_comb begin
    reserve_sum = '0;
    for (int c = 0; c < NumClasses; c++) begin
      reserve_sum = reserve_sum + reserve_sum_t'(cfg_i.class_reserve[c]);
    end
  end

  // Gateway reserve and link-snoop entries
  // While the link is enabled, requests never take the link-snoop entries, and the gateway
  // reserve sits on top of the shared entries. A gateway request may fill the shared entries and
  // the reserve but one, which only its write-backs may take. The limits are formed from the
  // configuration and kept in registers, so that admission compares the shared count against a
  // register.
  held_sum_t link_plain;  // link entries closed to every request
  held_sum_t link_gateway;  // link entries closed to a gateway request
  held_sum_t link_writeback;  // link entries closed to a gateway write-back

  function automatic reserve_sum_t shared_limit(held_sum_t held);
    return (held < held_sum_t'(TrkEntries)) ? reserve_sum_t'(held_sum_t'(TrkEntries) - held) : '0;
  endfunction

  always_comb begin
    link_plain = '0;
    link_gateway = '0;
    link_writeback = '0;
    if (cfg_i.link.enable) begin
      link_plain = held_sum_t'(LinkSnoopEntries) + held_sum_t'(cfg_i.link.gw_reserve);
      link_gateway = held_sum_t'(LinkSnoopEntries + 1);
      link_writeback = held_sum_t'(LinkSnoopEntries);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      online_q <= '1;
      evict_ok_q <= '1;
      reserve_q <= '0;
      shared_size_q <= reserve_sum_t'(TrkEntries);
      gateway_size_q <= reserve_sum_t'(TrkEntries);
      writeback_size_q <= reserve_sum_t'(TrkEntries);
      request_entries_q <= occupancy_t'(TrkEntries);
      link_q <= 1'b0;
      gateway_q <= '0;
      gateway_mask_q <= '0;
      init_done_q <= 1'b0;
    end else begin
      online_q <= cfg_i.agent_online;
      evict_ok_q <= agent_evict_ok_i;
      for (int c = 0; c < NumClasses; c++) begin
        reserve_q[c] <= occupancy_t'(cfg_i.class_reserve[c]);
      end
      shared_size_q <= shared_limit(held_sum_t'(reserve_sum) + link_plain);
      gateway_size_q <= shared_limit(held_sum_t'(reserve_sum) + link_gateway);
      writeback_size_q <= shared_limit(held_sum_t'(reserve_sum) + link_writeback);
      request_entries_q <= cfg_i.link.enable ? occupancy_t'(TrkEntries - LinkSnoopEntries) :
          occupancy_t'(TrkEntries);
      link_q <= cfg_i.link.enable;
      gateway_q <= cfg_i.link.gateway_id;
      gateway_mask_q <= cfg_i.link.enable ? agent_mask_t'(1) << cfg_i.link.gateway_id : '0;
      init_done_q <= init_done_i;
    end
  end

  // ==========================================================================
  // LINK CREDITS AND PORT QUEUE
  // ==========================================================================

  occupancy_t used_total_q;  // tracker entries held over all classes
  req_credit_t credit_owed_q;  // credits not yet returned to the link
  req_credit_t link_credits_q;  // credits the sender holds
  logic credit_return;
  logic credit_room;
  logic overrun;
  logic flit_push;
  logic head_pop;

  // A credit is withheld unless every flit on the link or in the queue would still find a tracker entry.
  // A full tracker otherwise retries each later request, and the resends wait behind fresh requests while
  // their reserved entries stay idle. Reserved entries count as free here, because their resends need
  // credits too. The link-snoop entries do not.
  assign credit_room = (occupancy_t'(ReqCredits) - occupancy_t'(credit_owed_q)) <
      (request_entries_q - used_total_q);
  assign credit_return = init_done_q && (credit_owed_q != '0) && credit_room;
  assign overrun = req_valid_i && (link_credits_q == '0);
  assign flit_push = req_valid_i && !overrun;
  assign req_credit_o = credit_return;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_owed_q  <= req_credit_t'(ReqCredits);
      link_credits_q <= '0;
    end else begin
      credit_owed_q  <= credit_owed_q - req_credit_t'(credit_return) + req_credit_t'(head_pop);
      link_credits_q <= link_credits_q + req_credit_t'(credit_return) - req_credit_t'(flit_push);
    end
  end

  // The head of the port queue is a register of its own, decoded as it is loaded. A flit pushed in
  // cycle 0 is at the head in cycle 1, straight from the link when the queue behind it is empty.
  // The queue keeps a power-of-two depth, one more than the credits need, so that its read never
  // passes the last entry.
  logic queue_in_valid;
  logic queue_ready;
  logic queue_valid;
  logic queue_pop;
  req_flit_t queue_data;
  logic head_valid_q;
  logic head_open;
  logic head_load;
  req_flit_t head_next;

  assign head_open = !head_valid_q || head_pop;
  assign head_load = head_open && (queue_valid || flit_push);
  assign queue_pop = head_open && queue_valid;
  assign queue_in_valid = flit_push && (queue_valid || !head_open);
  assign head_next = queue_valid ? queue_data : req_flit_i;

  fb_fifo #(
    .T    (req_flit_t),
    .Depth(ReqCredits)
  ) u_port_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (queue_in_valid),
    .in_ready_o (queue_ready),
    .in_data_i  (req_flit_i),
    .out_valid_o(queue_valid),
    .out_ready_i(queue_pop),
    .out_data_o (queue_data)
  );

  // ==========================================================================
  // DECODE
  // ==========================================================================

  // Fields that depend on the flit alone are decoded into the head register
  typedef struct packed {
    req_info_t info;
    logic fields_bad;  // atomic or stash fields out of range
    logic source_bad;
    logic is_evict;
    logic is_writeback;  // may take the write-back entry of the gateway reserve
    logic resend;
  } head_t;

  function automatic head_t decode(req_flit_t flit);
    head_t result;
    logic atomic_bad;
    logic atomic_misaligned;
    logic atomic_cas_misaligned;
    logic stash_bad;
    logic stash_once;
    logic stash_write;
    result = '0;
    result.info.opcode = flit.opcode;
    result.info.src = flit.src;
    result.info.txn_id = flit.txn_id;
    result.info.line = paddr_line(flit.addr);
    result.info.offset = flit.addr[LineOffW-1:0];
    result.info.qos = flit.qos;
    result.info.atomic_op = flit.atomic_op;
    result.info.atomic_dword = flit.atomic_dword;
    // Misaligned operands, and a compare-swap pair not aligned to twice its size, are malformed
    atomic_misaligned = flit.atomic_dword ? (flit.addr[2:0] != '0) : (flit.addr[1:0] != '0);
    atomic_cas_misaligned = (flit.atomic_op == ATOMIC_CAS)
        && (flit.atomic_dword ? flit.addr[3] : flit.addr[2]);
    atomic_bad = (flit.opcode == REQ_ATOMIC)
        && ((flit.atomic_op > ATOMIC_UMAX) || atomic_misaligned || atomic_cas_misaligned);

    // Stash fields
    // The target and its enable bit are zero on a request without a stash, so a later unit never
    // acts on a target the requester did not name.
    stash_once = (flit.opcode == REQ_STASH_ONCE_SHARED) || (flit.opcode == REQ_STASH_ONCE_UNIQUE);
    stash_write = (flit.opcode == REQ_WRITE_UNIQUE_FULL) || (flit.opcode == REQ_WRITE_UNIQUE_PTL);
    stash_bad = (flit.stash && !(stash_once || stash_write)) || (stash_once && !flit.stash) ||
        (flit.stash && (32'(flit.stash_tgt) >= NumAgents));
    result.info.stash = flit.stash;
    result.info.stash_tgt = flit.stash ? agent_t'(flit.stash_tgt) : '0;
    result.fields_bad = atomic_bad || stash_bad;
    result.source_bad = (32'(flit.src) >= NumAgents);
    // WriteClean is no eviction here, so an agent going offline keeps its line for the sweep
    result.is_evict = (flit.opcode == REQ_EVICT_CLEAN) || (flit.opcode == REQ_EVICT_DIRTY);
    result.is_writeback = result.is_evict || (flit.opcode == REQ_WRITE_CLEAN);
    result.resend = !flit.allow_retry;
    return result;
  endfunction

  head_t head_q;
  head_t head_decoded;
  req_info_t head;

  assign head_decoded = decode(head_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_open) begin
      head_valid_q <= head_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q <= head_decoded;
    end
  end

  assign head = head_q.info;

  logic head_valid;
  logic offline;
  logic resend;
  logic resend_granted;
  logic malformed;
  logic source_bad;
  logic refuse;  // remote line while the link is disabled, or asked for by the gateway
  logic gateway;  // gateway request while the link is enabled
  logic head_error;

  retry_count_t [NumClasses-1:0][NumAgents-1:0] retried_q;
  retry_count_t [NumClasses-1:0][NumAgents-1:0] granted_q;
  agent_mask_t reclaim_q;  // agents whose grants are to be taken back

  assign head_valid = head_valid_q;
  assign source_bad = head_q.source_bad;
  assign offline = !online_q[head.src] && !(head_q.is_evict && evict_ok_q[head.src]);
  assign resend = head_q.resend;
  assign resend_granted = (granted_q[head.qos][head.src] != '0);
  // A resend of an offline agent is refused as offline, also when its grant reserved no entry or was
  // reclaimed
  assign malformed = head_q.fields_bad || source_bad ||
      (resend && !resend_granted && !offline);
  assign head_error = malformed || offline || refuse;

  // Admitted request
  // admit_req_o leaves a copy of the head that nothing else reads, so that no buffer tree of the
  // head bits that admission decodes (class, source) comes in front of the port. The copy has a
  // reset and head_q has none, so synthesis keeps the two apart.
  // The stash target's enable bit is taken every cycle for the request at the head in the next
  // cycle, from the active mask of this cycle. A stash thus sees the mask one cycle behind fb_cfg,
  // like the online bits, and carries the bit of the cycle in which it is admitted.
  // The map decode and the gateway compare are registered the same way, so the map and the link
  // settings also act from the second cycle after a commit. The remote flag of the admitted request
  // rides in admit_req_q like the stash enable bit, and the marks that the tracker entry keeps for
  // the gateway count in admit_mark_q. The refusal and gateway flags that admission
  // reads are kept for the loaded and for the kept request in registers of their own and selected
  // after them, because a select in front of the registers lets synthesis share one decode behind
  // the late head_load.
  req_info_t admit_req_q;
  req_info_t admit_req_next;
  admit_mark_t admit_mark_q;
  admit_mark_t admit_mark_next;
  logic stash_enabled_load;  // request loaded into the head
  logic stash_enabled_hold;  // request kept at the head
  logic remote_load;
  logic remote_hold;
  logic gateway_src_load;
  logic gateway_src_hold;
  logic head_loaded_q;
  logic refuse_load_q;
  logic refuse_hold_q;
  logic gateway_load_q;
  logic gateway_hold_q;

  assign stash_enabled_load = head_decoded.info.stash &&
      cfg_i.stash_enable[head_decoded.info.stash_tgt];
  assign stash_enabled_hold = head.stash && cfg_i.stash_enable[head.stash_tgt];
  assign remote_load = map_remote(head_decoded.info.line, cfg_i.map);
  assign remote_hold = map_remote(head.line, cfg_i.map);
  assign gateway_src_load = head_decoded.info.src == cfg_i.link.gateway_id;
  assign gateway_src_hold = head.src == cfg_i.link.gateway_id;

  always_comb begin
    admit_req_next = head_load ? head_decoded.info : admit_req_q;
    admit_req_next.stash_enabled = head_load ? stash_enabled_load : stash_enabled_hold;
    admit_req_next.remote = cfg_i.link.enable && (head_load ? remote_load : remote_hold);
    admit_mark_next.gateway = cfg_i.link.enable && (head_load ? gateway_src_load : gateway_src_hold);
    admit_mark_next.writeback = head_load ? head_decoded.is_writeback : head_q.is_writeback;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_req_q <= '0;
      admit_mark_q <= '0;
      head_loaded_q <= 1'b0;
      refuse_load_q <= 1'b0;
      refuse_hold_q <= 1'b0;
      gateway_load_q <= 1'b0;
      gateway_hold_q <= 1'b0;
    end else begin
      admit_req_q <= admit_req_next;
      admit_mark_q <= admit_mark_next;
      head_loaded_q <= head_load;
      refuse_load_q <= remote_load && (!cfg_i.link.enable || gateway_src_load);
      refuse_hold_q <= remote_hold && (!cfg_i.link.enable || gateway_src_hold);
      gateway_load_q <= cfg_i.link.enable && gateway_src_load;
      gateway_hold_q <= cfg_i.link.enable && gateway_src_hold;
    end
  end

  assign refuse = head_loaded_q ? refuse_load_q : refuse_hold_q;
  assign gateway = head_loaded_q ? gateway_load_q : gateway_hold_q;

  // ==========================================================================
  // CLASS OCCUPANCY
  // ==========================================================================

  // The occupancy of a class, entries held plus grants not yet used, is kept in a register of its
  // own, which keeps the sum out of the room compare. The gateway's are counted apart.
  occupancy_t [NumClasses-1:0] used_q;  // tracker entries held
  occupancy_t [NumClasses-1:0] reserved_q;  // credit grants not yet used
  occupancy_t [NumClasses-1:0] occupancy_q;
  occupancy_t [NumClasses-1:0] overflow_q;  // occupancy past the backed reserve
  reserve_sum_t shared_used;
  logic [NumClasses-1:0] class_room;
  logic shared_room;
  logic gateway_room;
  logic writeback_room;
  logic head_room;

  // Backed reserves
  // A reserve is open to its class only as far as free entries back it, because entries of other
  // classes held at a commit stay with their transactions. A lowered reserve applies with the
  // commit. A raised one grows in steps, one class a cycle, taken from the class's own overflow or
  // from the free entries outside every backed reserve. Plain shared admissions keep to the
  // committed reserves, so they leave the entries that a raise waits for. Enabling the link closes
  // every reserve, which then grows again, because entries held at the commit may sit in the
  // link-snoop entries or the gateway reserve.
  occupancy_t [NumClasses-1:0] backed_q;  // reserve backed by free entries, at most reserve_q
  reserve_sum_t backed_shared_size_q;  // entries outside every backed reserve
  reserve_sum_t backed_gateway_size_q;  // shared entries open to a gateway request, backed reserves
  reserve_sum_t backed_writeback_size_q;  // shared entries open to a gateway write-back, backed reserves
  occupancy_t [NumClasses-1:0] backed_cap;  // backed reserve after the commit of this cycle
  reserve_sum_t backed_sum;
  logic link_rise;
  logic reserve_commit;
  logic [NumClasses-1:0] raise_pending;
  logic raise_found;
  class_t raise_class;
  occupancy_t raise_gap;  // committed reserve less the backed one
  occupancy_t raise_own;  // overflow of the class, taken at no cost
  reserve_sum_t raise_top;  // top of the free entries that a raise may take
  occupancy_t raise_free;
  occupancy_t raise_take;
  occupancy_t raise_step;
  occupancy_t [NumClasses-1:0] raise;

  // Gateway occupancy
  // While the link is enabled, the gateway's requests in entries and its grants not yet used are
  // counted apart from every class, so a class reserve never holds them and every gateway entry
  // lies in the shared entries or the gateway reserve. The gateway keeps GW_RESERVE entries at all
  // times, the last of them only for a write-back, and a write-back entry while it holds no
  // write-back. Only then may it go past the committed limits, up to the backed ones. A raise step
  // leaves those entries free and takes every other entry that frees, so a gateway past its reserve
  // never takes an entry that a raise waits for. The tracker entry keeps the marks of its request,
  // which tell the gateway's entries and write-backs apart when they free.
  reserve_sum_t class_shared;  // overflow of the classes
  occupancy_t gw_used_q;  // gateway entries and counted grants
  occupancy_t gw_writeback_q;  // gateway write-backs in entries
  occupancy_t [NumClasses-1:0] gw_granted_q;  // gateway grants given with the link enabled
  occupancy_t gw_excess_q;  // gateway entries past its reserve
  logic gw_general_open_q;  // below the reserve less the write-back entry
  logic gw_writeback_open_q;  // below the reserve, or no write-back held

  always_comb begin
    class_shared = '0;
    for (int c = 0; c < NumClasses; c++) begin
      class_shared = class_shared + reserve_sum_t'(overflow_q[c]);
    end
    shared_used = class_shared + reserve_sum_t'(gw_used_q);
    for (int c = 0; c < NumClasses; c++) begin
      class_room[c] = occupancy_q[c] < backed_q[c];
    end
  end

  assign link_rise = cfg_i.link.enable && !link_q;

  always_comb begin
    reserve_commit = link_rise;
    backed_sum = '0;
    for (int c = 0; c < NumClasses; c++) begin
      reserve_commit = reserve_commit || (occupancy_t'(cfg_i.class_reserve[c]) != reserve_q[c]);
      if (link_rise) begin
        backed_cap[c] = '0;
      end else if (occupancy_t'(cfg_i.class_reserve[c]) < backed_q[c]) begin
        backed_cap[c] = occupancy_t'(cfg_i.class_reserve[c]);
      end else begin
        backed_cap[c] = backed_q[c];
      end
      backed_sum = backed_sum + reserve_sum_t'(backed_cap[c]);
    end
  end

  // Raise step
  // The lowest class with a raise pending is picked from flops. Its step takes the larger of its own
  // overflow and the free entries outside every backed reserve, with the gateway's entries up to its
  // reserve counted above them, and a commit in this cycle holds the step back. At most one entry is
  // taken by a request or a grant in the same cycle, and only below the committed limits or within
  // the gateway reserve, so the step never takes it twice.
  always_comb begin
    raise_found = 1'b0;
    raise_class = '0;
    for (int c = 0; c < NumClasses; c++) begin
      raise_pending[c] = backed_q[c] < reserve_q[c];
      if (raise_pending[c] && !raise_found) begin
        raise_found = 1'b1;
        raise_class = class_t'(c);
      end
    end
  end

  assign raise_gap = reserve_q[raise_class] - backed_q[raise_class];
  assign raise_own = overflow_q[raise_class];
  assign raise_top = backed_shared_size_q - reserve_sum_t'(gw_excess_q);
  assign raise_free = (class_shared < raise_top) ? occupancy_t'(raise_top - class_shared) : '0;
  assign raise_take = (raise_own > raise_free) ? raise_own : raise_free;
  assign raise_step = (!raise_found || reserve_commit) ? '0 :
      (raise_take < raise_gap) ? raise_take : raise_gap;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      raise[c] = (raise_class == class_t'(c)) ? raise_step : '0;
    end
  end

  logic reserve_raise_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_raise_q <= 1'b0;
    end else begin
      reserve_raise_q <= raise_found;
    end
  end

  assign reserve_raise_o = reserve_raise_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backed_q <= '0;
      backed_shared_size_q <= reserve_sum_t'(TrkEntries);
      backed_gateway_size_q <= reserve_sum_t'(TrkEntries);
      backed_writeback_size_q <= reserve_sum_t'(TrkEntries);
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        backed_q[c] <= backed_cap[c] + raise[c];
      end
      backed_shared_size_q <= shared_limit(held_sum_t'(backed_sum) + link_plain) -
          reserve_sum_t'(raise_step);
      backed_gateway_size_q <= shared_limit(held_sum_t'(backed_sum) + link_gateway) -
          reserve_sum_t'(raise_step);
      backed_writeback_size_q <= shared_limit(held_sum_t'(backed_sum) + link_writeback) -
          reserve_sum_t'(raise_step);
    end
  end

  // Shared entries past the plain limit belong to the gateway reserve. The committed limits hold for
  // the gateway as for any agent, and the backed ones only below its reserve, so that entries of a
  // raise still held by other classes do not shut out the gateway. A gateway request takes no class
  // reserve.
  assign shared_room = shared_used < shared_size_q;
  assign gateway_room = (shared_used < gateway_size_q) ||
      (gw_general_open_q && (shared_used < backed_gateway_size_q));
  assign writeback_room = (shared_used < writeback_size_q) ||
      (gw_writeback_open_q && (shared_used < backed_writeback_size_q));
  assign head_room = gateway ? (head_q.is_writeback ? writeback_room : gateway_room) :
      (class_room[head.qos] || shared_room);

  // ==========================================================================
  // CREDIT GRANTS
  // ==========================================================================

  // An agent whose offline operation has completed still gets a grant for every request it has
  // waiting, so that each resend is answered with an error. Such a grant reserves no entry, because
  // the resend is refused. An agent whose old grants are still being reclaimed gets no other grant.
  agent_mask_t retired;  // offline operation completed
  agent_mask_t [NumClasses-1:0] waiting;
  agent_mask_t [NumClasses-1:0] agent_waiting;  // waiting agents other than the gateway
  logic [NumClasses-1:0] class_waiting;
  logic [NumClasses-1:0] gateway_waiting;
  logic [NumClasses-1:0] gateway_ready;
  logic [NumClasses-1:0] class_ready;
  logic [NumClasses-1:0] class_grant;
  agent_mask_t [NumClasses-1:0] agent_grant;
  logic [NumClasses-1:0] agent_advance;
  logic grant_candidate;
  logic grant_fire;
  logic grant_entry;  // the grant reserves an entry
  class_t grant_class;
  agent_t grant_agent;

  assign retired = ~(online_q | evict_ok_q);

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int a = 0; a < NumAgents; a++) begin
        waiting[c][a] = (retried_q[c][a] != '0) && (retired[a] || !reclaim_q[a]);
      end
      agent_waiting[c] = waiting[c] & ~gateway_mask_q;
      class_waiting[c] = |agent_waiting[c];
      gateway_waiting[c] = link_q && waiting[c][gateway_q];
    end
  end

  // Each class keeps the next agent to grant in a candidate register, chosen a cycle ahead, which keeps
  // the agent search out of the response and counter paths. The agent arbiter moves on when its
  // candidate is granted or no longer waits, so a class that loses its room keeps its place in the
  // round-robin order.
  // While the link is enabled the gateway is never a candidate and does not make its class wait,
  // because its room is not the class's room. A gateway without room would otherwise hold the
  // candidate register and retry the fresh requests of its class while the class reserve is free.
  // Its retried requests are granted on a path of their own, past a candidate without room, and the
  // candidate keeps its place. A candidate chosen before the link was enabled, or before the agent
  // became the gateway, stops waiting and is replaced. A gateway grant never takes the write-back
  // entry, because the resend may be any of its retried requests.
  logic [NumClasses-1:0] cand_valid_q;
  agent_t [NumClasses-1:0] cand_agent_q;
  logic [NumClasses-1:0] cand_live;  // the candidate still waits
  logic [NumClasses-1:0] cand_ready;
  logic [NumClasses-1:0] cand_load;
  agent_t [NumClasses-1:0] pick_agent;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      cand_live[c] = cand_valid_q[c] && agent_waiting[c][cand_agent_q[c]];
      cand_ready[c] = cand_live[c] &&
          (class_room[c] || shared_room || retired[cand_agent_q[c]]);
      gateway_ready[c] = gateway_waiting[c] &&
          (gateway_room || retired[gateway_q]);
      class_ready[c] = cand_ready[c] || gateway_ready[c];
      cand_load[c] = !cand_live[c] || (grant_fire && class_grant[c] && cand_ready[c]);
      agent_advance[c] = cand_load[c] && class_waiting[c];
    end
  end

  assign grant_candidate = |class_ready;

  fb_rr_arb #(
    .N(NumClasses)
  ) u_class_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (class_ready),
    .gnt_o    (class_grant),
    .advance_i(grant_fire)
  );

  for (genvar c = 0; c < NumClasses; c++) begin : g_agent_arb
    fb_rr_arb #(
      .N(NumAgents)
    ) u_agent_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (agent_waiting[c]),
      .gnt_o    (agent_grant[c]),
      .advance_i(agent_advance[c])
    );
  end

  always_comb begin
    grant_class = '0;
    grant_agent = '0;
    for (int c = 0; c < NumClasses; c++) begin
      pick_agent[c] = '0;
      for (int a = 0; a < NumAgents; a++) begin
        if (agent_grant[c][a]) begin
          pick_agent[c] = agent_t'(a);
        end
      end
      if (class_grant[c]) begin
        grant_class = class_t'(c);
        grant_agent = cand_ready[c] ? cand_agent_q[c] : gateway_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= '0;
      cand_agent_q <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        if (cand_load[c]) begin
          cand_valid_q[c] <= class_waiting[c];
          cand_agent_q[c] <= pick_agent[c];
        end
      end
    end
  end

  // ==========================================================================
  // GRANT RECLAIM
  // ==========================================================================

  // Grants still held by an agent whose offline operation has completed go back to their classes.
  // A walker visits one agent a cycle and stays while the agent holds a grant, taking back one grant
  // per class each cycle, which keeps the agent search out of the occupancy counters. An agent that
  // comes online again gets no grant until the walker has left it.
  agent_t reclaim_agent_q;
  agent_mask_t reclaim_done;
  logic [NumClasses-1:0] reclaim_held;
  logic [NumClasses-1:0] reclaim;
  logic reclaim_stay;
  logic grant_used;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      reclaim_held[c] = reclaim_q[reclaim_agent_q] && (granted_q[c][reclaim_agent_q] != '0);
      reclaim[c] = reclaim_held[c] && !(grant_used && (head.qos == class_t'(c)) &&
                                        (head.src == reclaim_agent_q));
    end
    reclaim_stay = |reclaim_held;
    reclaim_done = '0;
    reclaim_done[reclaim_agent_q] = !reclaim_stay;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reclaim_q <= '0;
      reclaim_agent_q <= '0;
    end else begin
      reclaim_q <= (reclaim_q & ~reclaim_done) | retired;
      if (!reclaim_stay) begin
        reclaim_agent_q <= (32'(reclaim_agent_q) == NumAgents - 1) ? '0 : reclaim_agent_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // ADMISSION
  // ==========================================================================

  // A fresh request waits while a grant is pending, so grants take free entries first. It also waits
  // when its class has room but the tracker has not yet shown the freed entry, which avoids a
  // needless retry.
  // The head is offered to the tracker whether or not it has a free entry, and both sides take it
  // while trk_free_i is high, so the tracker's free flop does not run back out through admit_valid_o.
  logic fresh;
  logic fresh_room;
  logic fresh_offer;
  logic resend_offer;
  logic admit_offer;
  logic resend_admit;
  logic admit;
  logic retry_fire;
  logic error_fire;
  logic local_error_fire;  // malformed or offline, logged by the ingress
  logic link_error_fire;  // a remote line only, logged as source 8
  logic error_frees_grant;
  logic rsp_open;

  // A gateway request waits only for grants of its own, because other agents of its class may be
  // waiting for entries that its reserve keeps apart, and the other requests of the class never wait
  // for a gateway grant. A gateway write-back does not wait at all, because no grant can give it the
  // write-back entry.
  assign fresh = head_valid && !head_error && !resend;
  assign fresh_room = head_room &&
      !(gateway ? (gateway_waiting[head.qos] && !head_q.is_writeback) : class_waiting[head.qos]);
  assign fresh_offer = fresh && !grant_candidate && fresh_room;
  assign resend_offer = head_valid && !head_error && resend;
  assign admit_offer = fresh_offer || resend_offer;
  assign resend_admit = resend_offer && trk_free_i;
  assign admit = admit_offer && trk_free_i;
  assign retry_fire = fresh && !grant_candidate && !fresh_room && rsp_open;
  assign error_fire = head_valid && head_error && rsp_open;
  assign local_error_fire = error_fire && (malformed || offline);
  assign link_error_fire = error_fire && !malformed && !offline;
  assign grant_fire = grant_candidate && !(head_valid && head_error) && rsp_open;
  assign head_pop = admit || retry_fire || error_fire;
  assign error_frees_grant = error_fire && resend && !source_bad && resend_granted;
  assign grant_used = resend_admit || error_frees_grant;
  assign grant_entry = grant_fire && !retired[grant_agent];

  assign admit_valid_o = admit_offer;
  assign admit_req_o = admit_req_q;
  assign admit_mark_o = admit_mark_q;

  // Responses
  // A response leaves from a register, which the tracker empties when it takes the flit
  logic rsp_want;
  rsp_flit_t rsp_flit;
  logic rsp_valid_q;
  rsp_flit_t rsp_flit_q;

  assign rsp_open = !rsp_valid_q || rsp_ready_i;

  always_comb begin
    rsp_flit = '0;
    rsp_want = 1'b0;
    if (head_valid && head_error) begin
      rsp_want = 1'b1;
      rsp_flit.opcode = RSP_COMP;
      rsp_flit.tgt = head.src;
      rsp_flit.txn_id = head.txn_id;
      rsp_flit.qos = head.qos;
      rsp_flit.err = 1'b1;
    end else if (grant_candidate) begin
      rsp_want = 1'b1;
      rsp_flit.opcode = RSP_CREDIT_GRANT;
      rsp_flit.tgt = grant_agent;
      rsp_flit.qos = grant_class;
    end else if (fresh && !fresh_room) begin
      rsp_want = 1'b1;
      rsp_flit.opcode = RSP_RETRY_ACK;
      rsp_flit.tgt = head.src;
      rsp_flit.txn_id = head.txn_id;
      rsp_flit.qos = head.qos;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (rsp_open) begin
      rsp_valid_q <= rsp_want;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_open && rsp_want) begin
      rsp_flit_q <= rsp_flit;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_flit_o = rsp_flit_q;

  // Gateway count
  // A grant given to the gateway agent before the link was enabled stays with its class, and so
  // does its resend's grant. The open flags and the excess are formed from the next count and kept
  // in registers, which keeps them out of the raise step.
  logic gw_grant;
  logic gw_grant_used;  // the gateway's resend or refusal uses a counted grant
  logic [NumClasses-1:0] gw_reclaim;  // a counted grant is reclaimed
  logic gw_release;
  logic gw_release_writeback;
  logic gw_writeback_none;  // no write-back held in the next cycle
  occupancy_t gw_reclaim_count;
  occupancy_t gw_used_next;
  occupancy_t gw_writeback_next;
  occupancy_t gw_reserve_next;

  assign gw_grant = grant_entry && link_q && (grant_agent == gateway_q);
  assign gw_grant_used = grant_used && gateway && (gw_granted_q[head.qos] != '0);
  assign gw_release = release_valid_i && release_mark_i.gateway;
  assign gw_release_writeback = gw_release && release_mark_i.writeback;

  always_comb begin
    gw_reclaim_count = '0;
    for (int c = 0; c < NumClasses; c++) begin
      gw_reclaim[c] = reclaim[c] && link_q && (reclaim_agent_q == gateway_q) &&
          (gw_granted_q[c] != '0);
      gw_reclaim_count = gw_reclaim_count + occupancy_t'(gw_reclaim[c]);
    end
    gw_used_next = gw_used_q + occupancy_t'(admit && gateway) + occupancy_t'(gw_grant) -
        occupancy_t'(gw_grant_used) - occupancy_t'(gw_release) - gw_reclaim_count;
    gw_writeback_next = gw_writeback_q + occupancy_t'(admit && gateway && head_q.is_writeback) -
        occupancy_t'(gw_release_writeback);
    gw_writeback_none = cfg_i.link.enable && (gw_writeback_next == '0);
    gw_reserve_next = cfg_i.link.enable ? occupancy_t'(cfg_i.link.gw_reserve) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gw_used_q <= '0;
      gw_writeback_q <= '0;
      gw_granted_q <= '0;
      gw_excess_q <= '0;
      gw_general_open_q <= 1'b0;
      gw_writeback_open_q <= 1'b0;
    end else begin
      gw_used_q <= gw_used_next;
      gw_writeback_q <= gw_writeback_next;
      gw_excess_q <= ((gw_used_next + occupancy_t'(gw_writeback_none)) > gw_reserve_next) ?
          gw_used_next + occupancy_t'(gw_writeback_none) - gw_reserve_next : '0;
      gw_general_open_q <= (gw_used_next + 1'b1) < gw_reserve_next;
      gw_writeback_open_q <= (gw_used_next < gw_reserve_next) || gw_writeback_none;
      for (int c = 0; c < NumClasses; c++) begin
        gw_granted_q[c] <= gw_granted_q[c] + occupancy_t'(gw_grant && (grant_class == class_t'(c))) -
            occupancy_t'(gw_grant_used && (head.qos == class_t'(c))) - occupancy_t'(gw_reclaim[c]);
      end
    end
  end

  // Occupancy and retry bookkeeping
  // The overflow is registered with the occupancy. It is taken from the occupancy less the backed
  // reserve, formed from flops and the configuration ahead of the counter steps, which come late
  // and so pass through one small adder only. The difference is biased by ExcessBias to keep it
  // unsigned, and the reserve is the one that backed_q holds in the next cycle. The gateway's
  // requests and counted grants stay out of the classes.
  localparam int unsigned ExcessW = OccupancyW + 1;
  localparam logic [ExcessW-1:0] ExcessBias = ExcessW'(1) << OccupancyW;

  typedef logic [ExcessW-1:0] excess_t;

  logic [NumClasses-1:0] class_admit;
  logic [NumClasses-1:0] class_release;
  logic [NumClasses-1:0] class_grant_entry;
  logic [NumClasses-1:0] class_grant_used;
  logic [NumClasses-1:0] class_reclaim;
  logic [NumClasses-1:0][1:0] class_up;
  logic [NumClasses-1:0][2:0] class_down;
  excess_t [NumClasses-1:0] excess;
  excess_t [NumClasses-1:0] excess_next;
  occupancy_t [NumClasses-1:0] overflow_next;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      class_admit[c] = admit && !gateway && (head.qos == class_t'(c));
      class_release[c] = release_valid_i && !release_mark_i.gateway &&
          (release_class_i == class_t'(c));
      class_grant_entry[c] = grant_entry && !gw_grant && (grant_class == class_t'(c));
      class_grant_used[c] = grant_used && !gw_grant_used && (head.qos == class_t'(c));
      class_reclaim[c] = reclaim[c] && !gw_reclaim[c];
      class_up[c] = {class_admit[c], class_grant_entry[c]};
      class_down[c] = {class_release[c], class_grant_used[c], class_reclaim[c]};
      excess[c] = ExcessBias + excess_t'(occupancy_q[c]) - excess_t'(backed_cap[c]);
      excess_next[c] = excess[c] + excess_t'(class_up[c][1]) + excess_t'(class_up[c][0]) -
          excess_t'(class_down[c][2]) - excess_t'(class_down[c][1]) - excess_t'(class_down[c][0]) -
          excess_t'(raise[c]);
      overflow_next[c] = excess_next[c][OccupancyW] ? excess_next[c][OccupancyW-1:0] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      used_total_q <= '0;
      reserved_q <= '0;
      occupancy_q <= '0;
      overflow_q <= '0;
      retried_q <= '0;
      granted_q <= '0;
    end else begin
      used_total_q <= used_total_q + occupancy_t'(admit) - occupancy_t'(release_valid_i);
      for (int c = 0; c < NumClasses; c++) begin
        used_q[c] <= used_q[c] + occupancy_t'(class_admit[c]) - occupancy_t'(class_release[c]);
        reserved_q[c] <= reserved_q[c] + occupancy_t'(class_grant_entry[c]) -
            occupancy_t'(class_grant_used[c]) - occupancy_t'(class_reclaim[c]);
        occupancy_q[c] <= occupancy_q[c] + occupancy_t'(class_up[c][1]) +
            occupancy_t'(class_up[c][0]) -
            occupancy_t'(class_down[c][2]) - occupancy_t'(class_down[c][1]) -
            occupancy_t'(class_down[c][0]);
        overflow_q[c] <= overflow_next[c];
      end
      if (retry_fire) begin
        retried_q[head.qos][head.src] <= retried_q[head.qos][head.src] + 1'b1;
      end
      if (grant_fire) begin
        retried_q[grant_class][grant_agent] <= retried_q[grant_class][grant_agent] - 1'b1;
      end
      for (int c = 0; c < NumClasses; c++) begin
        if (reclaim[c]) begin
          granted_q[c][reclaim_agent_q] <= granted_q[c][reclaim_agent_q] - 1'b1;
        end
      end
      if (grant_entry && !(grant_used && grant_class == head.qos && grant_agent == head.src)) begin
        granted_q[grant_class][grant_agent] <= granted_q[grant_class][grant_agent] + 1'b1;
      end
      if (grant_used && !(grant_entry && grant_class == head.qos && grant_agent == head.src)) begin
        granted_q[head.qos][head.src] <= granted_q[head.qos][head.src] - 1'b1;
      end
    end
  end

  // ==========================================================================
  // ERRORS AND EVENTS
  // ==========================================================================

  // A decode error is logged at once. An overrun waits in a one-deep slot for a free cycle, and
  // overruns that meet a full slot are merged into one event.
  err_event_t overrun_event;
  err_event_t overrun_q;
  err_event_t err_q;
  err_event_t link_err_q;

  always_comb begin
    overrun_event = '0;
    overrun_event.valid = 1'b1;
    overrun_event.code = ERR_CREDIT_OVERRUN;
    overrun_event.irq = 1'b1;
    overrun_event.agent = req_flit_i.src;
    overrun_event.line = paddr_line(req_flit_i.addr);
    overrun_event.set = line_set(paddr_line(req_flit_i.addr));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q <= '0;
      err_q <= '0;
    end else begin
      err_q <= '0;
      if (local_error_fire) begin
        err_q.valid <= 1'b1;
        err_q.code <= malformed ? ERR_REQ_MALFORMED : ERR_REQ_OFFLINE;
        err_q.agent <= head.src;
        err_q.line <= head.line;
        err_q.set <= line_set(head.line);
      end else if (overrun_q.valid) begin
        err_q <= overrun_q;
      end
      if (overrun) begin
        overrun_q <= overrun_event;
      end else if (!local_error_fire) begin
        overrun_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_err_q <= '0;
    end else begin
      link_err_q <= '0;
      if (link_error_fire) begin
        link_err_q.valid <= 1'b1;
        link_err_q.code <= link_q ? ERR_LINK_MAP : ERR_LINK_DISABLED;
        link_err_q.irq <= 1'b1;
        link_err_q.agent <= head.src;
        link_err_q.line <= head.line;
        link_err_q.set <= line_set(head.line);
      end
    end
  end

  assign err_o = err_q;
  assign link_err_o = link_err_q;

  // Fields of the configuration that admission does not use
  logic unused_cfg;
  map_addr_t [NumMapRanges-1:0] unused_map_size;

  for (genvar n = 0; n < NumMapRanges; n++) begin : g_unused_map
    assign unused_map_size[n] = cfg_i.map[n].size;
  end

  assign unused_cfg = ^{cfg_i.way_enable, cfg_i.migratory_enable, cfg_i.migratory_threshold,
                        cfg_i.sweep_share, cfg_i.speculation_enable, cfg_i.link.link_agent_id,
                        unused_map_size};

  // Events leave from a register, a cycle after they happen
  perf_vec_t perf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_q <= '0;
    end else begin
      perf_q <= '0;
      perf_q[PERF_REQ_ACCEPTED] <= admit;
      perf_q[PERF_RETRY] <= retry_fire;
    end
  end

  assign perf_o = perf_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  logic [OccupancyW+1:0] total_occupancy;
  logic [OccupancyW+1:0] used_sum;
  logic [NumClasses-1:0][31:0] granted_sum;

  always_comb begin
    total_occupancy = (OccupancyW + 2)'(gw_used_q);
    used_sum = (OccupancyW + 2)'(gw_used_q);
    for (int c = 0; c < NumClasses; c++) begin
      total_occupancy = total_occupancy + (OccupancyW + 2)'(occupancy_q[c]);
      used_sum = used_sum + (OccupancyW + 2)'(used_q[c]) - (OccupancyW + 2)'(gw_granted_q[c]);
      granted_sum[c] = '0;
      for (int a = 0; a < NumAgents; a++) begin
        granted_sum[c] = granted_sum[c] + 32'(granted_q[c][a]);
      end
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_grant_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(reserved_q[c]) + 32'(gw_granted_q[c]) == granted_sum[c]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(occupancy_q[c]) == 32'(used_q[c]) + 32'(reserved_q[c]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        overflow_q[c] == ((occupancy_q[c] > backed_q[c]) ? occupancy_q[c] - backed_q[c] : '0));
  end

  c_grant_going_offline :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      grant_fire && !online_q[grant_agent] && evict_ok_q[grant_agent]);

  c_grant_without_entry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) grant_fire && !grant_entry);

  c_grant_reclaimed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |reclaim);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(credit_owed_q) + 32'(link_credits_q) <= ReqCredits);
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_in_valid |-> queue_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_valid |-> head_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_pop |-> head_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_flit_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(total_occupancy) <= TrkEntries);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(used_total_q) == 32'(used_sum));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
    {admit, retry_fire, error_fire}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retry_fire |-> retried_q[head.qos][head.src] != '1);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_fire |-> granted_q[grant_class][grant_agent] != '1);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_fire |-> retired[grant_agent] || !reclaim_q[grant_agent]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i && !release_mark_i.gateway |-> used_q[release_class_i] != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({req_valid_i, rsp_ready_i}));

  // Admitted request and stash fields
  req_info_t head_view;  // the head as the tracker sees it
  agent_mask_t stash_mask_past;  // active mask of the cycle before

  always_comb begin
    head_view = head;
    head_view.stash_enabled = admit_req_q.stash_enabled;
    head_view.remote = admit_req_q.remote;
  end

  always_ff @(posedge clk_i) begin
    stash_mask_past <= cfg_i.stash_enable;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_q |-> admit_req_o == head_view);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_load && head_next.stash && (32'(head_next.stash_tgt) >= NumAgents) |=>
      head_valid_q && !admit_offer);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_offer && head.stash |->
      head.opcode inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_STASH_ONCE_SHARED,
                          REQ_STASH_ONCE_UNIQUE});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_offer && (head.opcode inside {REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE}) |->
      head.stash);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_offer && !head.stash |-> (admit_req_o.stash_tgt == '0) && !admit_req_o.stash_enabled);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_offer && head.stash |-> admit_req_o.stash_enabled == stash_mask_past[head.stash_tgt]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_offer |->
      !$isunknown({admit_req_o.stash, admit_req_o.stash_tgt, admit_req_o.stash_enabled}));

  // Remote lines
  map_range_t [NumMapRanges-1:0] map_past;  // active map of the cycle before
  logic head_remote;

  always_ff @(posedge clk_i) begin
    map_past <= cfg_i.map;
  end

  assign head_remote = map_remote(head.line, map_past);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_q |-> admit_req_o.remote == (link_q && head_remote));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_q |-> refuse == (head_remote && (!link_q || head.src == gateway_q)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_q |-> gateway == (link_q && head.src == gateway_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_q && refuse |-> !admit_offer);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_q |-> !gateway && !(|gateway_ready));

  c_link_disabled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) link_error_fire && !link_q);

  c_link_map :
  cover property (@(posedge clk_i) disable iff (!rst_ni) link_error_fire && link_q);

  c_remote_admitted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admit && admit_req_o.remote);

  // Backed reserves
  // Without the link the backed reserves and the overflows never count past the tracker. With it,
  // once they are within the entries open to requests they stay there, so requests keep off the
  // link-snoop entries. Entries held when the link is enabled can leave them above for a while.
  logic link_settled_q;
  logic entry_taken;
  reserve_sum_t pending_sum;
  reserve_sum_t backed_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_settled_q <= 1'b0;
    end else begin
      link_settled_q <= link_q && (link_settled_q || (shared_used <= backed_writeback_size_q));
    end
  end

  always_comb begin
    pending_sum = '0;
    backed_total = '0;
    for (int c = 0; c < NumClasses; c++) begin
      pending_sum = pending_sum + reserve_sum_t'(reserve_q[c] - backed_q[c]);
      backed_total = backed_total + reserve_sum_t'(backed_q[c]);
    end
  end

  assign entry_taken = (admit && !resend) || grant_entry;

  for (genvar c = 0; c < NumClasses; c++) begin : g_backed_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) backed_q[c] <= reserve_q[c]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(raise[c]) <= 32'(reserve_q[c]) - 32'(backed_q[c]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        raise[c] != '0 |-> (raise[c] <= overflow_q[c]) ||
        32'(raise[c]) + 32'(class_shared) + 32'(gw_excess_q) <= 32'(backed_shared_size_q));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) link_rise |=> backed_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(backed_shared_size_q) == 32'(shared_size_q) + 32'(pending_sum));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(backed_writeback_size_q) + 32'(backed_total) + (link_q ? LinkSnoopEntries : 0) ==
      TrkEntries);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !link_q |-> shared_used <= backed_writeback_size_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_settled_q |-> shared_used <= backed_writeback_size_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_settled_q |-> 32'(total_occupancy) <= 32'(request_entries_q));

  // Occupancy never past the entries open to requests, so a request never takes a link-snoop entry
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_taken |-> 32'(total_occupancy) < 32'(request_entries_q));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(shared_size_q) <= 32'(backed_shared_size_q) &&
      32'(backed_shared_size_q) <= 32'(backed_gateway_size_q) &&
      32'(backed_gateway_size_q) <= 32'(backed_writeback_size_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(shared_size_q) <= 32'(gateway_size_q) && 32'(gateway_size_q) <= 32'(writeback_size_q) &&
      32'(writeback_size_q) <= 32'(backed_writeback_size_q) &&
      32'(writeback_size_q) + 32'(pending_sum) == 32'(backed_writeback_size_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !link_q |-> backed_shared_size_q == backed_writeback_size_q &&
      backed_gateway_size_q == backed_writeback_size_q && shared_size_q == writeback_size_q &&
      gateway_size_q == writeback_size_q && 32'(request_entries_q) == TrkEntries);

  // Gateway count
  // Counted grants are grants the gateway holds, and the gateway mark of the admitted request
  // matches the gateway flag. Past the committed limits the gateway takes an entry only below its
  // reserve, so an entry that a raise waits for goes to the raise.
  occupancy_t gw_reserve_past;  // GW_RESERVE of the cycle before while the link was enabled

  always_ff @(posedge clk_i) begin
    gw_reserve_past <= cfg_i.link.enable ? occupancy_t'(cfg_i.link.gw_reserve) : '0;
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_gateway_grant_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !link_q |-> gw_granted_q[c] == '0);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        link_q |-> 32'(gw_granted_q[c]) <= 32'(granted_q[c][gateway_q]));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !link_q |-> gw_used_q == '0 && gw_writeback_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) gw_writeback_q <= gw_used_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_q |-> admit_mark_o.gateway == gateway &&
      admit_mark_o.writeback == head_q.is_writeback);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gw_release |-> gw_used_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gw_release_writeback |-> gw_writeback_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gw_excess_q == ((gw_used_q + (link_q && gw_writeback_q == '0) > gw_reserve_past) ?
      gw_used_q + (link_q && gw_writeback_q == '0) - gw_reserve_past : '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit && !resend && gateway && !head_q.is_writeback && !(shared_used < gateway_size_q) |->
      gw_general_open_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit && !resend && gateway && head_q.is_writeback && !(shared_used < writeback_size_q) |->
      gw_writeback_open_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gw_grant && !(shared_used < gateway_size_q) |-> gw_general_open_q);

  // Gateway apart from the class candidates
  // The gateway is decoded here from link_q and gateway_q, apart from the mask register that the
  // arbiters use.
  agent_mask_t gateway_decoded;

  assign gateway_decoded = link_q ? agent_mask_t'(1) << gateway_q : '0;

  assert property (@(posedge clk_i) disable iff (!rst_ni) gateway_mask_q == gateway_decoded);

  for (genvar c = 0; c < NumClasses; c++) begin : g_gateway_candidate_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (agent_grant[c] & gateway_decoded) == '0);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        link_q && $past(link_q) && $stable(gateway_q) && cand_valid_q[c] |->
        cand_agent_q[c] != gateway_q);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        class_waiting[c] == |(waiting[c] & ~gateway_decoded));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cand_live[c] && (class_room[c] || shared_room) |-> cand_ready[c]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_fire && class_grant[c] && cand_ready[c] |-> grant_agent == cand_agent_q[c]);
  end

  // A fresh request of another agent with room is admitted or waits for a grant, and is never
  // retried because the gateway waits in its class
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fresh && !gateway && head_room && !grant_candidate &&
      ((waiting[head.qos] & ~gateway_decoded) == '0) |-> fresh_offer);

  // Another agent's request takes a backed class entry or a shared entry within the plain limit,
  // never an entry of the gateway reserve
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fresh_offer && !gateway |-> class_room[head.qos] || shared_room);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_entry && !(link_q && grant_agent == gateway_q) |->
      class_room[grant_class] || shared_room);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_entry && link_q && grant_agent == gateway_q |-> gateway_room);

  c_reserve_raise_waits :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      raise_found && (raise_step == '0) && !reserve_commit);

  c_reserve_raise_from_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (raise_step != '0) && (raise_step > raise_own));

  c_reserve_raise_past_gateway :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      link_q && (raise_step != '0) && (shared_used >= backed_shared_size_q));

  c_gateway_reserve_lacking :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      admit && gateway && !resend && !(shared_used < gateway_size_q) && raise_found);

  c_gateway_reserve :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      admit && gateway && !resend && !shared_room);

  c_gateway_writeback_entry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      admit && gateway && !resend && !gateway_room);

  c_gateway_past_candidate :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      grant_fire && (grant_agent == gateway_q) && !cand_ready[grant_class]);

  c_class_past_gateway :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      admit && !gateway && !resend && gateway_waiting[head.qos]);

  c_gateway_fresh_past_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      admit && gateway && !resend && (|waiting[head.qos]));

endmodule
