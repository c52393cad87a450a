// One request of the link agent or one operation of a remote agent, served in its line's order
class fb_home_op;
  typedef enum int {
    STEP_WAIT,  // in the line's queue, or waiting for its answer latency
    STEP_SNOOP,  // snoop to the link agent open
    STEP_ACK,  // grant sent, CompAck awaited
    STEP_DATA,  // RSP_COMP_DBID sent, data awaited
    STEP_DONE
  } step_e;

  bit from_link;
  fb_req_flit_t req;
  int ra_op;
  int forced_snoop = -1;  // snoop opcode a test asked for, or -1
  line_t line;
  longint unsigned arrived;
  longint unsigned due;
  step_e step = STEP_WAIT;
  int slot = -1;
  bit self_snooped = 1'b0;  // a link ReadOnce or CleanShared that snooped its own socket first

  // SNOOP OF THE LINK AGENT
  snp_op_e snp_op;
  int snoop_sock;
  agent_t fwd_agent;
  txn_t fwd_txn;
  bit rsp_seen = 1'b0;
  fb_rsp_flit_t rsp;
  bit [1:0] dat_flits = '0;
  line_data_t dat_data;
  line_state_e dat_kept;
  line_state_e dat_fwd;
  bit [1:0] fwd_flits = '0;
  line_data_t fwd_data;
  line_state_e fwd_state;
  bit fwd_seen = 1'b0;
  bit answered_data = 1'b0;
  bit answered_fwd = 1'b0;

  // DATA AFTER RSP_COMP_DBID
  dat_op_e data_op;
  bit [1:0] data_flits = '0;
  line_data_t wdata;
  line_be_t wbe;
endclass

// The other socket's home as the link port sees it. It serves the link agent's requests by the home rules, keeps a
// directory of the link agent and of its own agents, who are taken together as one holder, and makes its own agents'
// traffic that snoops this socket.
class fb_remote_home;
  localparam int RaReadShared = 0;
  localparam int RaReadUnique = 1;
  localparam int RaCleanShared = 2;
  localparam int RaCleanInvalid = 3;
  localparam int RaEvict = 4;
  localparam int RaStore = 5;
  localparam int RaStash = 6;

  localparam int SockI = 0;
  localparam int SockS = 1;
  localparam int SockU = 2;

  localparam int OutReq = 0;
  localparam int OutRsp = 1;
  localparam int OutDat = 2;

  localparam agent_t RemoteAgentBase = agent_t'(NumAgents - 4);  // ids of the remote agents as forward targets

  virtual fb_tb_if vif;
  fb_knobs knobs;

  // SETTINGS
  bit enabled = 1'b0;  // a test has set up the link
  agent_t link_id = '0;
  bit ready = 1'b0;
  bit hold_ready = 1'b0;  // link_ready_i stays low while set
  longint unsigned ready_at = 0;
  bit hold_answers = 1'b0;  // link requests wait in their queues while set
  bit hold_snoops = 1'b0;  // LSNP flits wait while set
  line_t lines[$];  // remote lines of the remote agents' traffic
  int unsigned ra_max_open = 4;
  bit stop_agents = 1'b0;

  // DIRECTORY
  int sock[line_t];
  line_state_e ra_state[line_t];
  line_data_t ra_data[line_t];
  longint unsigned ra_seq = 0;

  // LINE ORDER
  fb_home_op queues[line_t][$];
  fb_home_op by_slot[int];
  bit link_open[line_t];
  int unsigned ra_open = 0;

  // RETRY
  fb_req_flit_t retried[int];
  int unsigned grants_open[NumClasses];
  longint unsigned grant_due[$];
  class_t grant_class[$];

  // CHANNELS TO THE SLICE
  fb_snp_flit_t snp_queue[$];
  fb_rsp_flit_t rsp_queue[$];
  fb_dat_flit_t dat_queue[$];
  int snp_credits = 0;
  int rsp_credits = 0;
  int dat_credits = 0;

  // CHANNELS FROM THE SLICE
  int out_held[3];
  longint unsigned out_due[3][$];
  bit hold_channel[3] = '{1'b0, 1'b0, 1'b0};  // credit returns of LREQ, LRSP out or LDAT out withheld

  // RECORDS FOR TESTS
  fb_req_flit_t lreq_seen[$];
  longint unsigned lreq_cycle[$];
  longint unsigned last_lreq_cycle[line_t];
  longint unsigned first_lreq_cycle = 0;
  longint unsigned ack_cycle[line_t];  // last link CompAck of the line
  int unsigned lreq_count[16];
  int unsigned lsnp_count[16];
  int unsigned retries = 0;
  int unsigned credit_grants = 0;
  int unsigned errors_sent = 0;
  int unsigned flagged_sent = 0;
  int unsigned declines = 0;
  int unsigned forwards_seen = 0;
  int unsigned snoop_data_seen = 0;
  int unsigned acks = 0;
  int unsigned writebacks = 0;
  int unsigned reclaimed = 0;
  longint unsigned last_activity = 0;

  function new(virtual fb_tb_if vif, fb_knobs knobs);
    this.vif = vif;
    this.knobs = knobs;
  endfunction

  function void clear();
    sock.delete();
    ra_state.delete();
    ra_data.delete();
    queues.delete();
    by_slot.delete();
    link_open.delete();
    retried.delete();
    grant_due.delete();
    grant_class.delete();
    snp_queue.delete();
    rsp_queue.delete();
    dat_queue.delete();
    foreach (grants_open[qos]) grants_open[qos] = 0;
    snp_credits = 0;
    rsp_credits = 0;
    dat_credits = 0;
    for (int ch = 0; ch < 3; ch++) begin
      out_held[ch] = 0;
      out_due[ch].delete();
    end
    ra_open = 0;
    ready = 1'b0;
    enabled = 1'b0;
  endfunction

  // The slice counts its link output credits from the first cycle after reset
  function void start(longint unsigned release_cycle);
    for (int idx = 0; idx < int'(knobs.link_req_credits); idx++) out_due[OutReq].push_back(now + 1 + longint'(idx));
    for (int idx = 0; idx < int'(OutCreditMax); idx++) begin
      out_due[OutRsp].push_back(now + 1 + longint'(idx));
      out_due[OutDat].push_back(now + 1 + longint'(idx));
    end
    ready_at = release_cycle + longint'(knobs.link_ready_delay);
  endfunction

  function bit idle();
    if (snp_queue.size() != 0 || rsp_queue.size() != 0 || dat_queue.size() != 0 || grant_due.size() != 0) return 1'b0;
    foreach (queues[line]) begin
      if (queues[line].size() != 0) return 1'b0;
    end
    return retried.num() == 0;
  endfunction

  function int sock_of(line_t line);
    return sock.exists(line) ? sock[line] : SockI;
  endfunction

  function line_state_e ra_of(line_t line);
    return ra_state.exists(line) ? ra_state[line] : ST_I;
  endfunction

  static function string sock_name(int value);
    case (value)
      SockI: return "I";
      SockS: return "S";
      default: return "unique";
    endcase
  endfunction

  // MEMORY IMAGE
  function line_data_t mem_line(line_t line);
    line_data_t value;
    bit [DataW-1:0] beat;
    fbm_remote_mem_read(longint'(line), 0, beat);
    value[DataW-1:0] = beat;
    fbm_remote_mem_read(longint'(line), 1, beat);
    value[2*DataW-1:DataW] = beat;
    return value;
  endfunction

  function void mem_write(line_t line, line_data_t value, line_be_t be);
    fbm_remote_mem_write(longint'(line), 0, value[DataW-1:0], be[BeW-1:0]);
    fbm_remote_mem_write(longint'(line), 1, value[2*DataW-1:DataW], be[2*BeW-1:BeW]);
  endfunction

  function void check_value(line_t line, line_data_t value, string what, bit older = 1'b0);
    if (fbm_remote_check(longint'(line), value, what, int'(older)) != 0) tb_error({"remote home: ", fbm_first_error()});
  endfunction

  function void set_ra(line_t line, line_state_e next);
    if (next == ST_I) ra_state.delete(line);
    else ra_state[line] = next;
    if (fbm_remote_agent(longint'(line), int'(next)) != 0) tb_error({"remote home: ", fbm_first_error()});
  endfunction

  // The remote agents give up a dirty copy to memory and keep at most keep
  function void ra_downgrade(line_t line, line_state_e keep);
    line_state_e held = ra_of(line);
    if (held == ST_M) begin
      mem_write(line, ra_data[line], '1);
      held = ST_E;
    end
    if (keep == ST_I) set_ra(line, ST_I);
    else if (held != ST_I && keep == ST_S) set_ra(line, ST_S);
    else if (held != ST_I) set_ra(line, held);
  endfunction

  // SLOTS
  function int alloc_slot(fb_home_op op);
    for (int slot = 0; slot < int'(NumSlots); slot++) begin
      if (!by_slot.exists(slot)) begin
        by_slot[slot] = op;
        op.slot = slot;
        return slot;
      end
    end
    tb_fail("remote home: no free slot");
    return -1;
  endfunction

  function void free_slot(fb_home_op op);
    if (op.slot >= 0 && by_slot.exists(op.slot) && by_slot[op.slot] == op) by_slot.delete(op.slot);
    op.slot = -1;
  endfunction

  // MESSAGES TO THE SLICE
  function void send_rsp(rsp_op_e opcode, fb_home_op op, line_state_e state = ST_I, bit err = 1'b0);
    fb_rsp_flit_t flit = '0;
    flit.opcode = opcode;
    flit.tgt = link_id;
    flit.txn_id = op.req.txn_id;
    flit.slot = op.slot < 0 ? '0 : slot_t'(op.slot);
    flit.state = state;
    flit.qos = op.req.qos;
    flit.err = err;
    rsp_queue.push_back(flit);
  endfunction

  function void send_line(dat_op_e opcode, fb_home_op op, line_state_e state, line_data_t value, line_be_t be, bit err);
    fb_dat_flit_t flit;
    for (int idx = 0; idx < FlitsPerLine; idx++) begin
      flit = '0;
      flit.opcode = opcode;
      flit.tgt = link_id;
      flit.txn_id = op.req.txn_id;
      flit.slot = slot_t'(op.slot);
      flit.flit_idx = idx[0];
      flit.state = state;
      flit.err = err;
      flit.be = be[idx*BeW+:BeW];
      flit.data = value[idx*DataW+:DataW];
      dat_queue.push_back(flit);
    end
  endfunction

  function void send_snoop(fb_home_op op, snp_op_e opcode);
    fb_snp_flit_t flit = '0;
    void'(alloc_slot(op));
    op.snp_op = opcode;
    op.snoop_sock = sock_of(op.line);
    op.step = fb_home_op::STEP_SNOOP;
    flit.opcode = opcode;
    flit.tgt = link_id;
    flit.slot = slot_t'(op.slot);
    flit.line = op.line;
    if (opcode inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_UNIQUE_FWD_CLEAN}) begin
      op.fwd_agent = RemoteAgentBase + agent_t'(fb_rand::below(4));
      if (op.fwd_agent == link_id) op.fwd_agent = RemoteAgentBase + agent_t'((int'(link_id - RemoteAgentBase) + 1) % 4);
      op.fwd_txn = txn_t'(fb_rand::below(256));
      flit.fwd_agent = op.fwd_agent;
      flit.fwd_txn_id = op.fwd_txn;
    end
    lsnp_count[opcode]++;
    snp_queue.push_back(flit);
  endfunction

  // LINK REQUESTS
  function void take_request(fb_req_flit_t req);
    line_t line = paddr_line(req.addr);
    fb_home_op op;
    lreq_count[req.opcode]++;
    lreq_seen.push_back(req);
    lreq_cycle.push_back(now);
    last_lreq_cycle[line] = now;
    if (first_lreq_cycle == 0) first_lreq_cycle = now;
    if (knobs.verbose != 0) $display("%0d LREQ %s txn %0d line 0x%0h qos %0d retry %0d", now, req.opcode.name(), req.txn_id,
                                     line, req.qos, req.allow_retry);

    if (req.src != link_id) tb_error($sformatf("LREQ %s line 0x%0h from src %0d, link agent id %0d", req.opcode.name(), line,
                                               req.src, link_id));
    if (int'(req.txn_id) >= int'(NumSlots)) tb_error($sformatf("LREQ %s line 0x%0h with txn_id %0d, not a slot",
                                                              req.opcode.name(), line, req.txn_id));
    if (req.stash) tb_error($sformatf("LREQ %s line 0x%0h with stash set", req.opcode.name(), line));
    if (req.opcode inside {REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE, REQ_READ_EXCL, REQ_STORE_EXCL}) begin
      tb_error($sformatf("LREQ line 0x%0h carries %s, which the proxy never sends", line, req.opcode.name()));
    end
    if (req.opcode != REQ_ATOMIC && req.addr[LineOffW-1:0] != 0) begin
      tb_error($sformatf("LREQ %s line 0x%0h with address offset %0d", req.opcode.name(), line, req.addr[LineOffW-1:0]));
    end
    if (!fbm_link_remote(longint'(line))) tb_error($sformatf("LREQ %s for line 0x%0h, which the map makes local",
                                                            req.opcode.name(), line));

    if (!req.allow_retry) begin
      if (!retried.exists(int'(req.txn_id))) begin
        tb_error($sformatf("LREQ %s line 0x%0h txn %0d resent with allow_retry clear but never retried", req.opcode.name(),
                           line, req.txn_id));
      end else begin
        if (retried[int'(req.txn_id)].opcode != req.opcode || paddr_line(retried[int'(req.txn_id)].addr) != line) begin
          tb_error($sformatf("LREQ txn %0d resent as %s line 0x%0h, retried as %s line 0x%0h", req.txn_id,
                             req.opcode.name(), line, retried[int'(req.txn_id)].opcode.name(),
                             paddr_line(retried[int'(req.txn_id)].addr)));
        end
        retried.delete(int'(req.txn_id));
      end
      if (grants_open[req.qos] == 0) tb_error($sformatf("LREQ %s line 0x%0h resent without a credit grant of class %0d",
                                                        req.opcode.name(), line, req.qos));
      else grants_open[req.qos]--;
    end else if (retried.exists(int'(req.txn_id))) begin
      tb_error($sformatf("LREQ %s line 0x%0h on txn %0d sent anew while that txn waits for a credit grant",
                         req.opcode.name(), line, req.txn_id));
    end
    if (link_open.exists(line)) tb_error($sformatf("LREQ %s line 0x%0h while another link request of the line is open",
                                                   req.opcode.name(), line));
    link_open[line] = 1'b1;

    op = new();
    op.from_link = 1'b1;
    op.req = req;
    op.line = line;
    op.arrived = now;
    op.due = now + longint'(fb_rand::range(knobs.link_lat_min, knobs.link_lat_max));
    queues[line].push_back(op);
  endfunction

  function void answered(fb_home_op op);
    link_open.delete(op.line);
  endfunction

  function void finish(fb_home_op op);
    op.step = fb_home_op::STEP_DONE;
    free_slot(op);
    if (!op.from_link && ra_open != 0) ra_open--;
  endfunction

  function bit is_read(req_op_e opcode);
    return opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE, REQ_UPGRADE};
  endfunction

  function void expect_sock(fb_home_op op, int want_mask, string what);
    int held = sock_of(op.line);
    if (((want_mask >> held) & 1) == 0) begin
      tb_error($sformatf("LREQ %s line 0x%0h while the link agent holds it %s at the remote home (%s)",
                         op.req.opcode.name(), op.line, sock_name(held), what));
    end
  endfunction

  function void grant(fb_home_op op, line_state_e state, line_data_t value);
    bit err = knobs.link_data_err_pct != 0 && fb_rand::percent(knobs.link_data_err_pct);
    if (err) flagged_sent++;
    void'(alloc_slot(op));
    send_line(DAT_COMP_DATA, op, state, value, '1, err);
    answered(op);
  endfunction

  // Home rules on the directory as it stands when the request reaches the head of its line
  function void serve_link(fb_home_op op);
    line_t line = op.line;
    int held = sock_of(line);
    line_state_e state;
    line_data_t value;

    if (!op.self_snooped && op.req.allow_retry && knobs.link_retry_pct != 0 && fb_rand::percent(knobs.link_retry_pct)) begin
      retried[int'(op.req.txn_id)] = op.req;
      send_rsp(RSP_RETRY_ACK, op);
      grant_due.push_back(now + 1 + longint'(fb_rand::below(knobs.link_grant_delay + 1)));
      grant_class.push_back(op.req.qos);
      retries++;
      answered(op);
      finish(op);
      return;
    end
    if (!op.self_snooped && is_read(op.req.opcode) && knobs.link_err_pct != 0 && fb_rand::percent(knobs.link_err_pct)) begin
      fbm_link_err_allow(longint'(line));
      send_rsp(RSP_COMP, op, ST_I, 1'b1);
      errors_sent++;
      answered(op);
      finish(op);
      return;
    end

    case (op.req.opcode)
      REQ_READ_SHARED: begin
        expect_sock(op, 1 << SockI, "ReadShared is sent from socket I");
        ra_downgrade(line, ST_S);
        state = ra_of(line) == ST_I && fb_rand::percent(knobs.link_grant_e_pct) ? ST_E : ST_S;
        if (state == ST_S && ra_of(line) == ST_I) set_ra(line, ST_S);
        sock[line] = state == ST_E ? SockU : SockS;
        grant(op, state, mem_line(line));
        op.step = fb_home_op::STEP_ACK;
      end
      REQ_READ_UNIQUE, REQ_UPGRADE: begin
        expect_sock(op, (1 << SockI) | (1 << SockS), "a unique request needs a socket without unique");
        if (op.req.opcode == REQ_UPGRADE && held == SockS) begin
          ra_downgrade(line, ST_I);
          sock[line] = SockU;
          void'(alloc_slot(op));
          send_rsp(RSP_COMP, op, ST_E);
          answered(op);
        end else if (ra_of(line) == ST_M && fb_rand::percent(knobs.link_dirty_pct)) begin
          value = ra_data[line];
          set_ra(line, ST_I);
          sock[line] = SockU;
          grant(op, ST_M, value);
        end else begin
          ra_downgrade(line, ST_I);
          sock[line] = SockU;
          grant(op, ST_E, mem_line(line));
        end
        op.step = fb_home_op::STEP_ACK;
      end
      REQ_READ_ONCE: begin
        if (held == SockU && !op.self_snooped) begin
          op.self_snooped = 1'b1;
          send_snoop(op, SNP_CLEAN_SHARED);
          return;
        end
        if (ra_of(line) == ST_M) ra_downgrade(line, ST_E);
        fbm_remote_read_once(longint'(line));
        grant(op, ST_I, mem_line(line));
        finish(op);
      end
      REQ_EVICT_CLEAN: begin
        sock.delete(line);
        send_rsp(RSP_COMP, op);
        answered(op);
        finish(op);
      end
      REQ_EVICT_DIRTY, REQ_WRITE_CLEAN: begin
        if (held == SockU) begin
          void'(alloc_slot(op));
          op.data_op = DAT_EVICT_DATA;
          op.step = fb_home_op::STEP_DATA;
          send_rsp(RSP_COMP_DBID, op);
        end else begin
          if (op.req.opcode == REQ_EVICT_DIRTY) sock.delete(line);
          send_rsp(RSP_COMP, op);
          finish(op);
        end
        answered(op);
      end
      REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_ATOMIC: begin
        expect_sock(op, 1 << SockI, "the socket eviction comes first");
        ra_downgrade(line, ST_I);
        void'(alloc_slot(op));
        op.data_op = op.req.opcode == REQ_ATOMIC ? DAT_ATOMIC_DATA : DAT_WRITE_DATA;
        op.step = fb_home_op::STEP_DATA;
        send_rsp(RSP_COMP_DBID, op);
        answered(op);
      end
      REQ_CLEAN_INVALID: begin
        expect_sock(op, 1 << SockI, "the socket eviction comes first");
        ra_downgrade(line, ST_I);
        send_rsp(RSP_COMP, op);
        answered(op);
        finish(op);
      end
      REQ_CLEAN_SHARED: begin
        if (held == SockU && !op.self_snooped) begin
          op.self_snooped = 1'b1;
          send_snoop(op, SNP_CLEAN_SHARED);
          return;
        end
        if (ra_of(line) == ST_M) ra_downgrade(line, ST_E);
        send_rsp(RSP_COMP, op);
        answered(op);
        finish(op);
      end
      default: begin
        tb_error($sformatf("LREQ %s line 0x%0h is not served by the remote home", op.req.opcode.name(), line));
        answered(op);
        finish(op);
      end
    endcase
  endfunction

  // DATA AFTER RSP_COMP_DBID
  function void data_done(fb_home_op op);
    line_t line = op.line;
    line_data_t value;
    int size;
    int offset;
    bit [63:0] old_value;
    bit [63:0] operand;
    bit [63:0] swap;
    bit [63:0] mask;
    bit [63:0] result;
    line_be_t result_be;

    case (op.req.opcode)
      REQ_EVICT_DIRTY, REQ_WRITE_CLEAN: begin
        if (op.wbe == '1) begin
          check_value(line, op.wdata, $sformatf("%s data", op.req.opcode.name()), 1'b1);
          mem_write(line, op.wdata, '1);
          writebacks++;
        end else if (op.wbe == '0) begin
          // A link snoop that passed the request took the line, so memory holds it already
          check_value(line, mem_line(line), $sformatf("memory at %s data with byte enables clear", op.req.opcode.name()),
                      1'b1);
        end else begin
          tb_error($sformatf("%s data of line 0x%0h with byte enables %0h, neither all set nor all clear",
                             op.req.opcode.name(), line, op.wbe));
        end
        if (op.req.opcode == REQ_EVICT_DIRTY) sock.delete(line);
      end
      REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL: begin
        if (op.req.opcode == REQ_WRITE_UNIQUE_FULL && op.wbe != '1) begin
          tb_error($sformatf("WriteUniqueFull data of line 0x%0h with byte enables %0h", line, op.wbe));
        end
        mem_write(line, op.wdata, op.wbe);
        check_value(line, mem_line(line), "memory after a forwarded write");
      end
      REQ_ATOMIC: begin
        size = op.req.atomic_dword ? 8 : 4;
        offset = int'(op.req.addr[LineOffW-1:0]);
        mask = size == 8 ? '1 : 64'hffff_ffff;
        value = mem_line(line);
        old_value = '0;
        operand = '0;
        swap = '0;
        for (int idx = 0; idx < size; idx++) begin
          old_value[idx*8+:8] = value[(offset+idx)*8+:8];
          operand[idx*8+:8] = op.wdata[(offset+idx)*8+:8];
          if (offset + size + idx < 64) swap[idx*8+:8] = op.wdata[(offset+size+idx)*8+:8];
        end
        case (atomic_op_e'(op.req.atomic_op))
          ATOMIC_ADD: result = (old_value + operand) & mask;
          ATOMIC_SWAP: result = operand;
          ATOMIC_CAS: result = old_value == operand ? swap : old_value;
          ATOMIC_SMIN: result = signed_less(operand, old_value, size) ? operand : old_value;
          ATOMIC_SMAX: result = signed_less(old_value, operand, size) ? operand : old_value;
          ATOMIC_UMIN: result = operand < old_value ? operand : old_value;
          default: result = operand > old_value ? operand : old_value;
        endcase
        result_be = '0;
        for (int idx = 0; idx < size; idx++) begin
          result_be[offset+idx] = 1'b1;
          value[(offset+idx)*8+:8] = result[idx*8+:8];
        end
        send_line(DAT_ATOMIC_RESULT, op, ST_I, mem_line(line), result_be, 1'b0);
        mem_write(line, value, '1);
        check_value(line, value, "memory after a forwarded atomic");
      end
      default: ;
    endcase
    finish(op);
  endfunction

  static function bit signed_less(bit [63:0] a, bit [63:0] b, int size);
    if (size == 8) return $signed(a) < $signed(b);
    return $signed(a[31:0]) < $signed(b[31:0]);
  endfunction

  // REMOTE AGENTS
  function void ra_request(line_t line, int ra_op, int forced_snoop = -1, bit ahead = 1'b0);
    fb_home_op op = new();
    int pos;
    op.from_link = 1'b0;
    op.ra_op = ra_op;
    op.forced_snoop = forced_snoop;
    op.line = line;
    op.arrived = now;
    op.due = now;
    ra_open++;
    if (!ahead || !queues.exists(line)) begin
      queues[line].push_back(op);
      return;
    end

    // Ahead of every link request that has not started, as a request of a remote agent that came first
    pos = queues[line].size();
    for (int idx = 0; idx < queues[line].size(); idx++) begin
      if (queues[line][idx].step == fb_home_op::STEP_WAIT && queues[line][idx].from_link) begin
        pos = idx;
        break;
      end
    end
    queues[line].insert(pos, op);
  endfunction

  function void ra_traffic();
    line_t line;
    line_state_e held;
    int pick;
    if (!enabled || stop_agents || knobs.ra_rate == 0 || lines.size() == 0 || ra_open >= ra_max_open) return;
    if (fb_rand::below(1000) >= knobs.ra_rate) return;
    line = lines[fb_rand::below(lines.size())];
    held = ra_of(line);
    pick = fb_rand::below(100);
    if (fb_rand::percent(knobs.ra_stash_pct)) ra_request(line, RaStash);
    else if (held == ST_I) ra_request(line, pick < 45 ? RaReadShared : pick < 80 ? RaReadUnique :
                                           pick < 90 ? RaCleanShared : RaCleanInvalid);
    else if (held == ST_S) ra_request(line, pick < 50 ? RaReadUnique : pick < 85 ? RaEvict : RaCleanInvalid);
    else ra_request(line, pick < 50 ? RaStore : pick < 80 ? RaEvict : RaCleanShared);
  endfunction

  // The snoop the home rules send to the link agent for the operation, or -1 for none
  function int snoop_for(fb_home_op op);
    int held = sock_of(op.line);
    int odd = knobs.ra_odd_pct != 0 && fb_rand::percent(knobs.ra_odd_pct);
    if (op.forced_snoop >= 0) return op.forced_snoop;
    case (op.ra_op)
      RaReadShared: begin
        if (held == SockU) begin
          if (!fb_rand::percent(knobs.ra_fwd_pct)) return int'(SNP_SHARED);
          return fb_rand::percent(80) ? int'(SNP_SHARED_FWD) : int'(SNP_UNIQUE_FWD_CLEAN);
        end
        if (odd) return int'(fb_rand::percent(50) ? SNP_SHARED : SNP_SHARED_FWD);
        return -1;
      end
      RaReadUnique: begin
        if (held == SockU) return fb_rand::percent(knobs.ra_fwd_pct) ? int'(SNP_UNIQUE_FWD) : int'(SNP_UNIQUE);
        if (held == SockS) return int'(SNP_UNIQUE);
        if (odd) return int'(fb_rand::percent(50) ? SNP_UNIQUE : SNP_UNIQUE_FWD);
        return -1;
      end
      RaCleanShared: begin
        if (held == SockU || odd) return int'(SNP_CLEAN_SHARED);
        return -1;
      end
      RaCleanInvalid: begin
        if (held != SockI || odd) return int'(SNP_CLEAN_INVALID);
        return -1;
      end
      RaStash: return int'(fb_rand::percent(50) ? SNP_STASH_SHARED : SNP_STASH_UNIQUE);
      default: return -1;
    endcase
  endfunction

  function void serve_agent(fb_home_op op);
    int snoop;
    if (op.ra_op == RaReadShared && ra_of(op.line) != ST_I) op.ra_op = RaCleanShared;
    if (op.ra_op == RaReadUnique && ra_of(op.line) inside {ST_E, ST_M}) op.ra_op = RaStore;
    if (op.ra_op == RaStore && !(ra_of(op.line) inside {ST_E, ST_M})) op.ra_op = RaEvict;
    snoop = op.ra_op inside {RaStore, RaEvict} ? -1 : snoop_for(op);
    if (snoop >= 0) begin
      send_snoop(op, snp_op_e'(snoop));
      return;
    end
    agent_done(op);
  endfunction

  function void agent_done(fb_home_op op);
    line_t line = op.line;
    int word;
    bit [63:0] value;
    case (op.ra_op)
      RaReadShared: begin
        if (sock_of(line) == SockU) begin
        end else if (op.answered_fwd) begin
          ra_data[line] = op.fwd_data;
          set_ra(line, op.fwd_state);
        end else begin
          check_value(line, mem_line(line), "remote memory read by a remote agent");
          ra_data[line] = mem_line(line);
          set_ra(line, sock_of(line) == SockI ? ST_E : ST_S);
        end
      end
      RaReadUnique: begin
        if (sock_of(line) != SockI) begin
        end else if (op.answered_fwd && op.fwd_state == ST_M) begin
          ra_data[line] = op.fwd_data;
          set_ra(line, ST_M);
        end else begin
          if (!op.answered_fwd) check_value(line, mem_line(line), "remote memory read by a remote agent");
          ra_data[line] = op.answered_fwd ? op.fwd_data : mem_line(line);
          set_ra(line, ST_E);
        end
        if (fb_rand::percent(70)) ra_store(line);
      end
      RaStore: ra_store(line);
      RaCleanShared: if (ra_of(line) == ST_M) ra_downgrade(line, ST_E);
      RaCleanInvalid, RaEvict: ra_downgrade(line, ST_I);
      default: ;
    endcase
    finish(op);
  endfunction

  function void ra_store(line_t line);
    int word = fb_rand::below(8);
    bit [63:0] value;
    if (!(ra_of(line) inside {ST_E, ST_M})) return;
    ra_seq++;
    value = {16'hfa11, 48'(ra_seq)};
    if (fbm_remote_store(longint'(line), word, longint'(value)) != 0) tb_error({"remote home: ", fbm_first_error()});
    ra_data[line][word*64+:64] = value;
    ra_state[line] = ST_M;
  endfunction

  // SNOOP ANSWERS
  function bit snoop_complete(fb_home_op op);
    bit answer = op.rsp_seen || op.dat_flits == 2'b11;
    bit fwd_due = (op.rsp_seen && op.rsp.opcode == RSP_SNP_RESP_FWDED) || (op.dat_flits == 2'b11 && op.dat_fwd != ST_I);
    return answer && (!fwd_due || op.fwd_flits == 2'b11);
  endfunction

  function void snoop_done(fb_home_op op);
    line_t line = op.line;
    line_state_e kept;
    line_state_e passed;
    bit data = op.dat_flits == 2'b11;
    bit fwd = op.fwd_flits == 2'b11;
    string what = $sformatf("link snoop %s line 0x%0h slot %0d (socket %s)", op.snp_op.name(), line, op.slot,
                            sock_name(op.snoop_sock));

    if (op.rsp_seen && data) tb_error({what, ": answered on LRSP out and on LDAT out"});
    if (op.snp_op inside {SNP_STASH_SHARED, SNP_STASH_UNIQUE}) begin
      if (!op.rsp_seen || op.rsp.opcode != RSP_STASH_DECLINE) tb_error({what, ": a stash offer was not declined"});
      else declines++;
      finish(op);
      return;
    end
    if (op.rsp_seen && !(op.rsp.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED})) begin
      tb_error($sformatf("%s: answered %s", what, op.rsp.opcode.name()));
    end
    kept = data ? op.dat_kept : op.rsp.state;
    passed = data ? op.dat_fwd : op.rsp.opcode == RSP_SNP_RESP_FWDED ? op.rsp.fwd_state : ST_I;

    // Kept state by the link snoop table
    case (op.snp_op)
      SNP_SHARED, SNP_SHARED_FWD: begin
        if (!(kept inside {ST_S, ST_I}) || (op.snoop_sock == SockI && kept != ST_I)) begin
          tb_error($sformatf("%s: kept %s", what, kept.name()));
        end
      end
      SNP_CLEAN_SHARED: begin
        if (!(kept == ST_I || (op.snoop_sock == SockS && kept == ST_S) || (op.snoop_sock == SockU && kept == ST_E))) begin
          tb_error($sformatf("%s: kept %s", what, kept.name()));
        end
      end
      default: if (kept != ST_I) tb_error($sformatf("%s: kept %s", what, kept.name()));
    endcase

    // Data and forwards
    if (data) begin
      snoop_data_seen++;
      if (op.snoop_sock == SockS) tb_error({what, ": snoop data from a socket that holds the line shared"});
      check_value(line, op.dat_data, "link snoop data", 1'b1);
      mem_write(line, op.dat_data, '1);
    end
    if (passed != ST_I || fwd) begin
      forwards_seen++;
      if (!fwd) tb_error({what, ": forward announced but not sent"});
      case (op.snp_op)
        SNP_SHARED_FWD: if (passed != ST_S || !data) tb_error($sformatf("%s: forward of %s, with data %0d", what,
                                                                        passed.name(), data));
        SNP_UNIQUE_FWD: begin
          if (!((passed == ST_M && !data) || (passed == ST_E && data))) begin
            tb_error($sformatf("%s: forward of %s, with data %0d", what, passed.name(), data));
          end
        end
        SNP_UNIQUE_FWD_CLEAN: if (passed != ST_E || !data) tb_error($sformatf("%s: forward of %s, with data %0d", what,
                                                                              passed.name(), data));
        default: tb_error({what, ": forward on a snoop that does not forward"});
      endcase
      if (op.fwd_state != passed) tb_error($sformatf("%s: forward carries %s, answer says %s", what, op.fwd_state.name(),
                                                     passed.name()));
      check_value(line, op.fwd_data, "link forward", 1'b1);
      op.answered_fwd = 1'b1;
    end
    op.answered_data = data;

    // Memory is current unless a remote agent holds the line dirty or the socket keeps it unique
    if (!(op.answered_fwd && passed == ST_M) && kept != ST_E && ra_of(line) != ST_M) begin
      check_value(line, mem_line(line), "remote memory after a link snoop");
    end

    // Socket state after the answer
    if (kept == ST_I) sock.delete(line);
    else if (kept == ST_S) sock[line] = SockS;

    free_slot(op);
    if (op.from_link) begin
      op.step = fb_home_op::STEP_WAIT;
      serve_link(op);
    end else begin
      agent_done(op);
    end
  endfunction

  // DRIVE
  function void drive_idle();
    vif.lsnp_valid = 1'b0;
    vif.lrsp_in_valid = 1'b0;
    vif.ldat_in_valid = 1'b0;
    vif.lreq_credit = 1'b0;
    vif.lrsp_out_credit = 1'b0;
    vif.ldat_out_credit = 1'b0;
  endfunction

  function bit held_back();
    return knobs.link_bp_pct != 0 && fb_rand::percent(knobs.link_bp_pct);
  endfunction

  function bit credit_due(int ch);
    if (hold_channel[ch]) return 1'b0;
    for (int idx = 0; idx < out_due[ch].size(); idx++) begin
      if (out_due[ch][idx] <= now) begin
        out_due[ch].delete(idx);
        out_held[ch]++;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void drive(bit in_reset);
    drive_idle();
    if (in_reset) begin
      vif.link_ready_in = 1'b0;
      return;
    end
    if (!ready && !hold_ready && now >= ready_at && ready_at != 0) ready = 1'b1;
    vif.link_ready_in = ready;

    while (grant_due.size() != 0 && grant_due[0] <= now) begin
      fb_home_op op = new();
      op.req = '0;
      op.req.qos = grant_class.pop_front();
      void'(grant_due.pop_front());
      send_rsp(RSP_CREDIT_GRANT, op);
      grants_open[op.req.qos]++;
      credit_grants++;
    end

    if (snp_queue.size() != 0 && snp_credits > 0 && !hold_snoops && !held_back()) begin
      snp_credits--;
      vif.lsnp_valid = 1'b1;
      vif.lsnp_flit = snp_queue.pop_front();
      if (knobs.verbose != 0) $display("%0d LSNP %s slot %0d line 0x%0h fwd %0d/%0d", now, vif.lsnp_flit.opcode.name(),
                                       vif.lsnp_flit.slot, vif.lsnp_flit.line, vif.lsnp_flit.fwd_agent,
                                       vif.lsnp_flit.fwd_txn_id);
      last_activity = now;
    end
    if (rsp_queue.size() != 0 && rsp_credits > 0 && !held_back()) begin
      rsp_credits--;
      vif.lrsp_in_valid = 1'b1;
      vif.lrsp_in_flit = rsp_queue.pop_front();
      if (knobs.verbose != 0) $display("%0d LRSPIN %s txn %0d slot %0d state %s qos %0d err %0d", now,
                                       vif.lrsp_in_flit.opcode.name(), vif.lrsp_in_flit.txn_id, vif.lrsp_in_flit.slot,
                                       vif.lrsp_in_flit.state.name(), vif.lrsp_in_flit.qos, vif.lrsp_in_flit.err);
      last_activity = now;
    end
    if (dat_queue.size() != 0 && dat_credits > 0 && !held_back()) begin
      dat_credits--;
      vif.ldat_in_valid = 1'b1;
      vif.ldat_in_flit = dat_queue.pop_front();
      if (knobs.verbose != 0) $display("%0d LDATIN %s txn %0d slot %0d idx %0d state %s err %0d", now,
                                       vif.ldat_in_flit.opcode.name(), vif.ldat_in_flit.txn_id, vif.ldat_in_flit.slot,
                                       vif.ldat_in_flit.flit_idx, vif.ldat_in_flit.state.name(), vif.ldat_in_flit.err);
      last_activity = now;
    end
    vif.lreq_credit = credit_due(OutReq);
    vif.lrsp_out_credit = credit_due(OutRsp);
    vif.ldat_out_credit = credit_due(OutDat);
  endfunction

  // SAMPLE
  function void take_output(int ch, string name);
    longint unsigned delay;
    out_held[ch]--;
    if (out_held[ch] < 0) begin
      tb_error($sformatf("slice sent a %s flit without a credit", name));
      out_held[ch] = 0;
      return;
    end
    delay = 1 + longint'(fb_rand::below(knobs.link_credit_delay + 1));
    if (knobs.link_out_bp_pct != 0 && fb_rand::percent(knobs.link_out_bp_pct)) delay += longint'(fb_rand::range(10, 60));
    out_due[ch].push_back(now + delay);
    last_activity = now;
  endfunction

  function void take_rsp(fb_rsp_flit_t rsp);
    fb_home_op op;
    if (knobs.verbose != 0) $display("%0d LRSPOUT %s txn %0d slot %0d state %s fwd %s", now, rsp.opcode.name(), rsp.txn_id,
                                     rsp.slot, rsp.state.name(), rsp.fwd_state.name());
    if (rsp.src != link_id) tb_error($sformatf("LRSP out %s from src %0d, link agent id %0d", rsp.opcode.name(), rsp.src,
                                               link_id));
    if (!by_slot.exists(int'(rsp.slot))) begin
      tb_error($sformatf("LRSP out %s to slot %0d, which waits for nothing", rsp.opcode.name(), rsp.slot));
      return;
    end
    op = by_slot[int'(rsp.slot)];
    if (rsp.opcode == RSP_COMP_ACK) begin
      if (op.step != fb_home_op::STEP_ACK || !op.from_link) begin
        tb_error($sformatf("CompAck on slot %0d, which waits for no CompAck", rsp.slot));
        return;
      end
      if (rsp.txn_id != op.req.txn_id) tb_error($sformatf("CompAck on slot %0d with txn_id %0d, request txn_id %0d",
                                                          rsp.slot, rsp.txn_id, op.req.txn_id));
      ack_cycle[op.line] = now;
      acks++;
      finish(op);
      return;
    end
    if (op.step != fb_home_op::STEP_SNOOP || op.rsp_seen || op.dat_flits != 0) begin
      tb_error($sformatf("LRSP out %s on slot %0d, which has no snoop answer open", rsp.opcode.name(), rsp.slot));
      return;
    end
    if (rsp.opcode == RSP_STASH_ACCEPT) tb_error($sformatf("the link agent accepted a stash of line 0x%0h", op.line));
    op.rsp_seen = 1'b1;
    op.rsp = rsp;
    if (snoop_complete(op)) snoop_done(op);
  endfunction

  function void take_dat(fb_dat_flit_t dat);
    fb_home_op op;
    if (knobs.verbose != 0) $display("%0d LDATOUT %s tgt %0d txn %0d slot %0d idx %0d state %s fwd %s be %0h", now,
                                     dat.opcode.name(), dat.tgt, dat.txn_id, dat.slot, dat.flit_idx, dat.state.name(),
                                     dat.fwd_state.name(), dat.be);
    if (!by_slot.exists(int'(dat.slot))) begin
      tb_error($sformatf("LDAT out %s to slot %0d, which waits for nothing", dat.opcode.name(), dat.slot));
      return;
    end
    op = by_slot[int'(dat.slot)];
    case (dat.opcode)
      DAT_COMP_DATA: begin
        if (op.step != fb_home_op::STEP_SNOOP || !(op.snp_op inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_UNIQUE_FWD_CLEAN})) begin
          tb_error($sformatf("forward on slot %0d, which has no forwarding snoop open", dat.slot));
          return;
        end
        if (dat.tgt != op.fwd_agent || dat.txn_id != op.fwd_txn) begin
          tb_error($sformatf("forward on slot %0d to agent %0d txn %0d, snoop named %0d txn %0d", dat.slot, dat.tgt,
                             dat.txn_id, op.fwd_agent, op.fwd_txn));
        end
        if (dat.flit_idx != op.fwd_flits[0]) tb_error($sformatf("forward on slot %0d: flit %0d out of order", dat.slot,
                                                                dat.flit_idx));
        if (op.fwd_flits != 0 && dat.state != op.fwd_state) tb_error($sformatf("forward on slot %0d: flits disagree on state",
                                                                                dat.slot));
        op.fwd_flits[dat.flit_idx] = 1'b1;
        op.fwd_data[dat.flit_idx*DataW+:DataW] = dat.data;
        op.fwd_state = dat.state;
      end
      DAT_SNP_RESP_DATA: begin
        if (op.step != fb_home_op::STEP_SNOOP || op.rsp_seen) begin
          tb_error($sformatf("snoop data on slot %0d, which has no snoop answer open", dat.slot));
          return;
        end
        if (dat.flit_idx != op.dat_flits[0]) tb_error($sformatf("snoop data on slot %0d: flit %0d out of order", dat.slot,
                                                                dat.flit_idx));
        if (dat.be != '1) tb_error($sformatf("snoop data on slot %0d with byte enables %0h", dat.slot, dat.be));
        op.dat_flits[dat.flit_idx] = 1'b1;
        op.dat_data[dat.flit_idx*DataW+:DataW] = dat.data;
        op.dat_kept = dat.state;
        op.dat_fwd = dat.fwd_state;
      end
      DAT_EVICT_DATA, DAT_WRITE_DATA, DAT_ATOMIC_DATA: begin
        if (op.step != fb_home_op::STEP_DATA || op.data_op != dat.opcode) begin
          tb_error($sformatf("%s on slot %0d, which asked for no such data", dat.opcode.name(), dat.slot));
          return;
        end
        if (dat.flit_idx != op.data_flits[0]) tb_error($sformatf("%s on slot %0d: flit %0d out of order", dat.opcode.name(),
                                                                 dat.slot, dat.flit_idx));
        op.data_flits[dat.flit_idx] = 1'b1;
        op.wdata[dat.flit_idx*DataW+:DataW] = dat.data;
        op.wbe[dat.flit_idx*BeW+:BeW] = dat.be;
        if (op.data_flits == 2'b11) data_done(op);
        return;
      end
      default: begin
        tb_error($sformatf("LDAT out opcode %s on slot %0d", dat.opcode.name(), dat.slot));
        return;
      end
    endcase
    if (dat.src != link_id) tb_error($sformatf("LDAT out %s from src %0d, link agent id %0d", dat.opcode.name(), dat.src,
                                               link_id));
    if (snoop_complete(op)) snoop_done(op);
  endfunction

  function void sample(bit in_reset);
    if (in_reset) return;

    // Credits the slice returns, only once both sides are ready
    if (vif.lsnp_credit || vif.lrsp_in_credit || vif.ldat_in_credit) begin
      if (!ready || vif.link_ready_out !== 1'b1) tb_error("slice returned a link credit before both link sides were ready");
    end
    if (vif.lsnp_credit) begin
      snp_credits++;
      if (snp_credits > int'(NumSlots)) tb_error($sformatf("slice returned more than %0d LSNP credits", NumSlots));
    end
    if (vif.lrsp_in_credit) begin
      rsp_credits++;
      if (rsp_credits > int'(RspInCredits)) tb_error("slice returned more LRSP in credits than it has buffers");
    end
    if (vif.ldat_in_credit) begin
      dat_credits++;
      if (dat_credits > int'(DatInCredits)) tb_error("slice returned more LDAT in credits than it has buffers");
    end

    if (vif.lreq_valid) begin
      take_output(OutReq, "LREQ");
      take_request(vif.lreq_flit);
    end
    if (vif.lrsp_out_valid) begin
      take_output(OutRsp, "LRSP out");
      take_rsp(vif.lrsp_out_flit);
    end
    if (vif.ldat_out_valid) begin
      take_output(OutDat, "LDAT out");
      take_dat(vif.ldat_out_flit);
    end

    ra_traffic();
    advance();
  endfunction

  // Each line serves its head, and a finished head lets the next one start in the same cycle
  function void advance();
    line_t busy[$];
    fb_home_op op;
    foreach (queues[line]) busy.push_back(line);
    foreach (busy[idx]) begin
      while (queues[busy[idx]].size() != 0) begin
        op = queues[busy[idx]][0];
        if (op.step == fb_home_op::STEP_WAIT) begin
          if (hold_answers && op.from_link) break;
          if (op.due > now) break;
          if (op.from_link) serve_link(op);
          else serve_agent(op);
        end
        if (op.step != fb_home_op::STEP_DONE) break;
        void'(queues[busy[idx]].pop_front());
      end
      if (queues[busy[idx]].size() == 0) queues.delete(busy[idx]);
    end
  endfunction

  // END OF TEST
  // A socket whose SF entry covers its agents coarsely keeps the line after its last agent has left, so lines the
  // link agent still holds are taken back with SNP_CLEAN_INVALID, as a home would before it reclaims memory
  function int unsigned reclaim();
    line_t held[$];
    foreach (sock[line]) held.push_back(line);
    foreach (held[idx]) ra_request(held[idx], RaCleanInvalid, int'(SNP_CLEAN_INVALID));
    reclaimed += held.size();
    return held.size();
  endfunction

  // The remote agents give their lines back, and the link agent must hold nothing once this socket is flushed
  function void finish_test();
    line_t held[$];
    foreach (ra_state[line]) held.push_back(line);
    foreach (held[idx]) ra_downgrade(held[idx], ST_I);
    foreach (sock[line]) begin
      tb_error($sformatf("link agent still holds line 0x%0h (%s) at the remote home after the flush", line,
                         sock_name(sock[line])));
    end
    if (!idle()) tb_error("remote home still has work open at the end of the test");
    if (snp_queue.size() != 0) tb_error("remote home snoops left unsent (no LSNP credit)");
  endfunction

  function void report();
    $display("STATS: link requests ReadShared %0d ReadUnique %0d Upgrade %0d ReadOnce %0d EvictClean %0d EvictDirty %0d WriteClean %0d forwarded %0d",
             lreq_count[REQ_READ_SHARED], lreq_count[REQ_READ_UNIQUE], lreq_count[REQ_UPGRADE], lreq_count[REQ_READ_ONCE],
             lreq_count[REQ_EVICT_CLEAN], lreq_count[REQ_EVICT_DIRTY], lreq_count[REQ_WRITE_CLEAN],
             lreq_count[REQ_WRITE_UNIQUE_FULL] + lreq_count[REQ_WRITE_UNIQUE_PTL] + lreq_count[REQ_ATOMIC] +
                 lreq_count[REQ_CLEAN_INVALID] + lreq_count[REQ_CLEAN_SHARED]);
    $display("STATS: link snoops %0d, snoop data %0d, forwards %0d, declines %0d, retries %0d, errors %0d, flagged %0d, CompAcks %0d, lines taken back at the end %0d",
             lsnp_count.sum(), snoop_data_seen, forwards_seen, declines, retries, errors_sent, flagged_sent, acks, reclaimed);
  endfunction
endclass
