class fb_agent;
  typedef enum int {
    MODE_IDLE,
    MODE_RANDOM,
    MODE_STREAM,
    MODE_MIXED
  } mode_e;

  typedef struct {
    req_op_e op;
    line_t line;
    txn_t txn;
    class_t qos;
    bit retried;
    bit [1:0] flits;
    line_data_t data;
    line_state_e state;
    slot_t slot;
    bit forwarded;
    bit err;
    longint unsigned sent;
    atomic_op_e atomic_op;
    bit atomic_dword;
    int offset;
    line_data_t wdata;  // write or operand data
    line_be_t wbe;
    line_be_t rbe;  // byte enables of an atomic result
    bit stash;  // write stash or StashOnce
    int unsigned stash_tgt;
    bit stash_grant;  // an accepted stash offer waiting for its data under this txn_id
  } pending_t;

  typedef struct {
    bit dirty;
    bit snooped;
    line_data_t data;
  } evict_buf_t;

  int id;
  fb_fabric fabric;
  fb_knobs knobs;

  // CACHE
  line_state_e state[line_t];
  line_data_t data[line_t];
  int capacity = 4;

  // REQUESTS
  pending_t pending[txn_t];
  txn_t line_txn[line_t];
  evict_buf_t evict_buf[line_t];
  int unsigned next_txn = 0;
  longint unsigned store_seq = 0;

  // TRAFFIC
  mode_e mode = MODE_IDLE;
  line_t lines[$];
  int unsigned rate_permille = 100;
  int unsigned max_outstanding = 2;
  int unsigned ops_left = 0;
  line_t stream_next;
  line_t stream_stride;
  bit random_qos = 1'b1;
  int fixed_qos = -1;  // class of every new request when not negative
  bit hold_grants = 1'b0;  // credit grants wait for use_grant instead of a resend at once

  // RESULTS
  int unsigned grants = 0;
  int unsigned retries = 0;
  int unsigned credit_grants = 0;
  int unsigned grants_held[NumClasses];
  int unsigned buffer_snoops = 0;
  int unsigned buffer_dbids = 0;  // CompDBID for an eviction whose buffer had answered a snoop
  line_state_e last_grant_state[line_t];
  bit last_grant_forwarded[line_t];
  bit last_grant_data[line_t];  // the last grant came with data
  bit last_grant_err[line_t];
  bit last_atomic_err = 1'b0;
  longint unsigned last_grant_cycle = 0;
  int unsigned errors = 0;  // RSP_COMP with err
  int unsigned excl_ok = 0;
  int unsigned excl_fail = 0;
  int unsigned writes = 0;
  int unsigned atomics = 0;
  int unsigned messages = 0;  // messages this agent sent to the home or another agent
  int unsigned snoop_delay = 0;  // cycles before a snoop answer leaves for the home
  int unsigned snoop_delay_max = 0;  // above snoop_delay, each answer takes a random delay between the two
  int unsigned snoops_seen = 0;
  longint unsigned retry_wait_max = 0;
  longint unsigned retry_since[txn_t];
  line_t excl_line;  // line of the last ReadExcl
  bit excl_tried = 1'b0;

  // STASHING
  int unsigned stash_accept_pct;  // offers accepted when no rule forces a decline
  bit stash_always_accept = 1'b0;
  bit stash_always_decline = 1'b0;
  int unsigned stash_answer_delay = 0;  // cycles before an accept or decline leaves
  int unsigned comp_ack_delay = 0;  // cycles before a CompAck leaves
  bit hold_write_data = 1'b0;  // WriteUnique data waits for release_writes after its CompDBID
  txn_t held_writes[$];
  slot_t held_write_slot[txn_t];
  int unsigned stash_sent = 0;
  int unsigned stash_offers = 0;
  int unsigned stash_accepts = 0;
  int unsigned stash_declines = 0;
  int unsigned stash_forced_declines = 0;  // declines the agent rules demanded
  int unsigned stash_grants = 0;
  int unsigned offers_of[line_t];
  snp_op_e last_offer_op[line_t];
  line_state_e last_stash_state[line_t];
  bit last_stash_err[line_t];
  longint unsigned last_offer_cycle = 0;
  longint unsigned last_stash_grant_cycle = 0;

  // WRITECLEAN
  int unsigned wclean_sent = 0;
  int unsigned wclean_comps = 0;
  int unsigned wclean_dbids = 0;
  int unsigned wclean_clear = 0;  // data sent with every byte enable clear
  int unsigned wclean_snoops = 0;  // snoops that met a pending WriteClean
  line_state_e wclean_state_at_dbid[line_t];
  bit wclean_be_armed = 1'b0;  // the next WriteClean data carries wclean_be instead of the rule's byte enables
  line_be_t wclean_be;

  // ONE EXTRA DAT FLIT
  // The next message of extra_op carries one more flit with inverted data and every byte enable set,
  // either a repeat of flit 0 between flits 0 and 1, or a copy of flit extra_idx after both flits.
  bit extra_armed = 1'b0;
  dat_op_e extra_op;
  bit extra_after = 1'b0;
  bit extra_idx = 1'b0;
  int unsigned extra_sent = 0;

  function new(int id, fb_fabric fabric, fb_knobs knobs);
    this.id = id;
    this.fabric = fabric;
    this.knobs = knobs;
    stash_accept_pct = knobs.stash_accept_pct;
  endfunction

  function void clear();
    state.delete();
    data.delete();
    pending.delete();
    line_txn.delete();
    evict_buf.delete();
    held_writes.delete();
    held_write_slot.delete();
    mode = MODE_IDLE;
    ops_left = 0;
    foreach (grants_held[qos]) grants_held[qos] = 0;
  endfunction

  function bit busy();
    return pending.num() != 0;
  endfunction

  function bit holds(line_t line);
    return state.exists(line);
  endfunction

  function line_state_e state_of(line_t line);
    return state.exists(line) ? state[line] : ST_I;
  endfunction

  // ISSUE
  function bit free_txn(output txn_t txn);
    int tries = 0;
    do begin
      txn = txn_t'(next_txn);
      next_txn = (next_txn + 1) % (1 << TxnW);
      tries++;
    end while (pending.exists(txn) && tries < (1 << TxnW));
    return !pending.exists(txn);
  endfunction

  function pending_t new_entry(req_op_e op, line_t line, txn_t txn);
    pending_t entry;
    entry.op = op;
    entry.line = line;
    entry.txn = txn;
    entry.qos = '0;
    entry.retried = 1'b0;
    entry.flits = '0;
    entry.data = '0;
    entry.state = ST_I;
    entry.slot = '0;
    entry.forwarded = 1'b0;
    entry.err = 1'b0;
    entry.sent = now;
    entry.atomic_op = ATOMIC_ADD;
    entry.atomic_dword = 1'b0;
    entry.offset = 0;
    entry.wdata = '0;
    entry.wbe = '0;
    entry.rbe = '0;
    entry.stash = 1'b0;
    entry.stash_tgt = 0;
    entry.stash_grant = 1'b0;
    return entry;
  endfunction

  // The stash fields are sent as given, so that a test can also send a target that the build does not have
  function bit issue(req_op_e op, line_t line, int offset = 0, atomic_op_e atomic_op = ATOMIC_ADD, bit dword = 1'b0,
                     bit stash = 1'b0, int unsigned stash_tgt = 0);
    fb_req_flit_t flit;
    pending_t entry;
    txn_t txn;

    if (line_txn.exists(line)) return 1'b0;
    if (!free_txn(txn)) return 1'b0;

    flit = '0;
    flit.opcode = op;
    flit.src = agent_t'(id);
    flit.txn_id = txn;
    flit.addr = {line, LineOffW'(offset)};
    if (fixed_qos >= 0) flit.qos = class_t'(fixed_qos);
    else flit.qos = random_qos ? class_t'(fb_rand::below(NumClasses)) : '0;
    flit.allow_retry = 1'b1;
    if (op == REQ_ATOMIC) begin
      flit.atomic_op = atomic_op;
      flit.atomic_dword = dword;
    end
    flit.stash = stash;
    flit.stash_tgt = stash_tgt_t'(stash_tgt);

    entry = new_entry(op, line, txn);
    entry.qos = flit.qos;
    entry.atomic_op = atomic_op;
    entry.atomic_dword = dword;
    entry.offset = offset;
    entry.stash = stash;
    entry.stash_tgt = stash_tgt;
    pending[txn] = entry;
    if (stash) stash_sent++;
    messages++;
    line_txn[line] = txn;
    fabric.send_req(flit);
    return 1'b1;
  endfunction

  function void close(txn_t txn);
    line_txn.delete(pending[txn].line);
    pending.delete(txn);
  endfunction

  function bit read_shared(line_t line);
    if (state.exists(line)) return 1'b0;
    return issue(REQ_READ_SHARED, line);
  endfunction

  function bit read_unique(line_t line);
    if (state.exists(line)) return 1'b0;
    return issue(REQ_READ_UNIQUE, line);
  endfunction

  function bit upgrade(line_t line);
    if (!state.exists(line) || !(state[line] inside {ST_S, ST_O})) return 1'b0;
    return issue(REQ_UPGRADE, line);
  endfunction

  function bit read_once(line_t line);
    if (state.exists(line)) return 1'b0;
    return issue(REQ_READ_ONCE, line);
  endfunction

  function bit read_excl(line_t line);
    if (!issue(REQ_READ_EXCL, line)) return 1'b0;
    excl_line = line;
    excl_tried = 1'b1;
    return 1'b1;
  endfunction

  function bit store_excl(line_t line);
    return issue(REQ_STORE_EXCL, line);
  endfunction

  function bit clean_shared(line_t line);
    return issue(REQ_CLEAN_SHARED, line);
  endfunction

  function bit clean_invalid(line_t line);
    return issue(REQ_CLEAN_INVALID, line);
  endfunction

  // Write data and byte enables are kept until the CompDBID asks for them
  function bit write_unique(line_t line, bit full, line_data_t value, line_be_t be);
    txn_t txn;
    if (state.exists(line)) return 1'b0;
    if (!issue(full ? REQ_WRITE_UNIQUE_FULL : REQ_WRITE_UNIQUE_PTL, line)) return 1'b0;
    txn = line_txn[line];
    pending[txn].wdata = value;
    pending[txn].wbe = full ? '1 : be;
    return 1'b1;
  endfunction

  // Write stash, a WriteUnique that offers the new line to the target
  function bit write_stash(line_t line, bit full, line_data_t value, line_be_t be, int unsigned target);
    txn_t txn;
    if (state.exists(line)) return 1'b0;
    if (!issue(full ? REQ_WRITE_UNIQUE_FULL : REQ_WRITE_UNIQUE_PTL, line, 0, ATOMIC_ADD, 1'b0, 1'b1, target)) return 1'b0;
    txn = line_txn[line];
    pending[txn].wdata = value;
    pending[txn].wbe = full ? '1 : be;
    return 1'b1;
  endfunction

  // The line stays in the cache in M or O until the home answers
  function bit write_clean(line_t line, bit stash = 1'b0, int unsigned stash_tgt = 0);
    if (!state.exists(line) || !(state[line] inside {ST_M, ST_O})) return 1'b0;
    if (!issue(REQ_WRITE_CLEAN, line, 0, ATOMIC_ADD, 1'b0, stash, stash_tgt)) return 1'b0;
    wclean_sent++;
    return 1'b1;
  endfunction

  function bit write_clean_open(line_t line);
    return line_txn.exists(line) && pending[line_txn[line]].op == REQ_WRITE_CLEAN;
  endfunction

  function bit stash_once(line_t line, bit want_unique, int unsigned target);
    return issue(want_unique ? REQ_STASH_ONCE_UNIQUE : REQ_STASH_ONCE_SHARED, line, 0, ATOMIC_ADD, 1'b0, 1'b1, target);
  endfunction

  // The operand sits at the address, and a compare-swap puts its swap value in the lanes above it
  function bit atomic(line_t line, atomic_op_e op, bit dword, int offset, bit [63:0] operand, bit [63:0] swap = '0);
    txn_t txn;
    int size = dword ? 8 : 4;
    if (!issue(REQ_ATOMIC, line, offset, op, dword)) return 1'b0;
    txn = line_txn[line];
    for (int idx = 0; idx < size; idx++) begin
      pending[txn].wdata[(offset + idx)*8+:8] = operand[idx*8+:8];
      pending[txn].wbe[offset+idx] = 1'b1;
      if (op == ATOMIC_CAS && offset + size + idx < 64) begin
        pending[txn].wdata[(offset+size+idx)*8+:8] = swap[idx*8+:8];
        pending[txn].wbe[offset+size+idx] = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  // Checks for a free transaction id first, because the model and the cache state change before the issue
  function bit evict(line_t line);
    bit dirty;
    if (!state.exists(line) || line_txn.exists(line) || pending.num() >= (1 << TxnW)) return 1'b0;
    dirty = state[line] inside {ST_M, ST_O};
    model_check(fbm_evict(id, longint'(line), int'(dirty)));
    evict_buf[line] = '{dirty: dirty, snooped: 1'b0, data: data[line]};
    state.delete(line);
    data.delete(line);
    return issue(dirty ? REQ_EVICT_DIRTY : REQ_EVICT_CLEAN, line);
  endfunction

  // A store from E or M writes one 64-bit word with the agent id and a sequence number
  function bit store(line_t line);
    int word;
    bit [63:0] value;
    if (!state.exists(line) || !(state[line] inside {ST_E, ST_M})) return 1'b0;
    if (state[line] == ST_E) set_state(line, ST_M);
    store_seq++;
    word = fb_rand::below(8);
    value = {16'(id), 48'(store_seq)};
    data[line][word*64+:64] = value;
    model_check(fbm_store(id, longint'(line), word, longint'(value)));
    return 1'b1;
  endfunction

  function void set_state(line_t line, line_state_e next);
    model_check(fbm_state(id, longint'(line), int'(next)));
    if (next == ST_I) begin
      state.delete(line);
      data.delete(line);
    end else begin
      state[line] = next;
    end
  endfunction

  // OUTGOING MESSAGES
  function int unsigned answer_delay();
    if (snoop_delay_max > snoop_delay) return fb_rand::range(snoop_delay, snoop_delay_max);
    return snoop_delay;
  endfunction

  function void send_rsp(rsp_op_e op, slot_t slot, txn_t txn, line_state_e kept, line_state_e passed);
    fb_rsp_flit_t flit;
    int unsigned delay = op inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED} ? answer_delay() : 0;
    flit = '0;
    flit.opcode = op;
    flit.src = agent_t'(id);
    flit.txn_id = txn;
    flit.slot = slot;
    flit.state = kept;
    flit.fwd_state = passed;
    messages++;
    if (delay != 0) fabric.send_rsp_late(flit, now + delay);
    else if (op inside {RSP_STASH_ACCEPT, RSP_STASH_DECLINE} && stash_answer_delay != 0) begin
      fabric.send_rsp_late(flit, now + stash_answer_delay);
    end else if (op == RSP_COMP_ACK && comp_ack_delay != 0) fabric.send_rsp_late(flit, now + comp_ack_delay);
    else fabric.send_rsp(flit);
  endfunction

  function void send_line(dat_op_e op, agent_t tgt, txn_t txn, slot_t slot, line_state_e kept, line_state_e passed,
                          line_data_t value, bit be_all, bit to_agent);
    send_line_be(op, tgt, txn, slot, kept, passed, value, be_all ? '1 : '0, to_agent);
  endfunction

  function void send_line_be(dat_op_e op, agent_t tgt, txn_t txn, slot_t slot, line_state_e kept, line_state_e passed,
                             line_data_t value, line_be_t be, bit to_agent);
    fb_dat_flit_t flit;
    int unsigned delay = op == DAT_SNP_RESP_DATA && !to_agent ? answer_delay() : 0;
    messages++;
    for (int idx = 0; idx < FlitsPerLine; idx++) begin
      flit = '0;
      flit.opcode = op;
      flit.src = agent_t'(id);
      flit.tgt = tgt;
      flit.txn_id = txn;
      flit.slot = slot;
      flit.flit_idx = idx[0];
      flit.state = kept;
      flit.fwd_state = passed;
      flit.be = be[idx*BeW+:BeW];
      flit.data = value[idx*DataW+:DataW];
      if (to_agent) fabric.forward(flit);
      else if (delay != 0) fabric.send_dat_late(flit, now + delay);
      else fabric.send_dat(flit);
      if (!to_agent && extra_armed && op == extra_op && (extra_after ? idx == FlitsPerLine - 1 : idx == 0)) begin
        flit.flit_idx = extra_after ? extra_idx : 1'b0;
        flit.be = '1;
        flit.data = ~value[flit.flit_idx*DataW+:DataW];
        fabric.send_dat(flit);
        extra_armed = 1'b0;
        extra_sent++;
      end
    end
  endfunction

  function void arm_extra_flit(dat_op_e op, bit after, bit idx);
    extra_armed = 1'b1;
    extra_op = op;
    extra_after = after;
    extra_idx = idx;
  endfunction

  // SNOOPS
  function void recv_snp(fb_snp_flit_t snp);
    line_t line = snp.line;
    line_state_e held;
    line_state_e kept;
    line_state_e passed;
    line_data_t value;
    bit dirty;
    bit forward;
    bit to_home;

    model_check(fbm_snoop(id, int'(snp.opcode), longint'(line), int'(snp.fwd_agent), int'(snp.fwd_txn_id),
                          int'(snp.slot)));
    fabric.env_snoop_seen(snp);
    snoops_seen++;
    if (write_clean_open(line)) wclean_snoops++;
    if (snp.opcode inside {SNP_STASH_SHARED, SNP_STASH_UNIQUE}) begin
      recv_stash_offer(snp);
      return;
    end

    // Eviction buffer answers while the eviction is pending
    if (!state.exists(line) && evict_buf.exists(line) && !evict_buf[line].snooped) begin
      dirty = evict_buf[line].dirty;
      value = evict_buf[line].data;
      evict_buf[line].snooped = 1'b1;
      buffer_snoops++;
      passed = ST_I;
      forward = 1'b0;
      case (snp.opcode)
        SNP_SHARED_FWD: begin
          forward = 1'b1;
          passed = ST_S;
        end
        SNP_UNIQUE_FWD, SNP_UNIQUE_FWD_CLEAN: begin
          forward = 1'b1;
          passed = ST_E;
        end
        default: ;
      endcase
      if (forward) begin
        model_check(fbm_data_out(id, longint'(line), DataForward, value, 1));
        send_line(DAT_COMP_DATA, snp.fwd_agent, snp.fwd_txn_id, snp.slot, passed, ST_I, value, 1'b1, 1'b1);
      end
      if (dirty) begin
        model_check(fbm_data_out(id, longint'(line), DataSnoop, value, 1));
        send_line(DAT_SNP_RESP_DATA, '0, '0, snp.slot, ST_I, passed, value, 1'b1, 1'b0);
      end else begin
        send_rsp(forward ? RSP_SNP_RESP_FWDED : RSP_SNP_RESP, snp.slot, '0, ST_I, passed);
      end
      return;
    end

    held = state_of(line);
    if (held == ST_I) begin
      send_rsp(RSP_SNP_RESP, snp.slot, '0, ST_I, ST_I);
      return;
    end
    value = data[line];
    dirty = held inside {ST_M, ST_O};
    kept = held;
    passed = ST_I;
    forward = 1'b0;
    to_home = 1'b0;

    case (snp.opcode)
      SNP_SHARED: begin
        kept = ST_S;
        to_home = dirty;
      end
      SNP_CLEAN_SHARED: begin
        kept = held == ST_M ? ST_E : (held == ST_O ? ST_S : held);
        to_home = dirty;
      end
      SNP_UNIQUE, SNP_CLEAN_INVALID: begin
        kept = ST_I;
        to_home = dirty;
      end
      SNP_SHARED_FWD: begin
        forward = 1'b1;
        passed = ST_S;
        kept = held inside {ST_M, ST_O} ? ST_O : ST_S;
      end
      SNP_UNIQUE_FWD: begin
        forward = 1'b1;
        passed = dirty ? ST_M : ST_E;
        kept = ST_I;
      end
      SNP_UNIQUE_FWD_CLEAN: begin
        forward = 1'b1;
        passed = ST_E;
        kept = ST_I;
        to_home = dirty;
      end
      default: tb_fail($sformatf("agent %0d got snoop opcode %0d", id, snp.opcode));
    endcase

    if (kept != held) set_state(line, kept);
    if (forward) begin
      model_check(fbm_data_out(id, longint'(line), DataForward, value, 1));
      send_line(DAT_COMP_DATA, snp.fwd_agent, snp.fwd_txn_id, snp.slot, passed, ST_I, value, 1'b1, 1'b1);
    end
    if (to_home) begin
      model_check(fbm_data_out(id, longint'(line), DataSnoop, value, 1));
      send_line(DAT_SNP_RESP_DATA, '0, '0, snp.slot, kept, passed, value, 1'b1, 1'b0);
    end else begin
      send_rsp(forward ? RSP_SNP_RESP_FWDED : RSP_SNP_RESP, snp.slot, '0, kept, passed);
    end
  endfunction

  // STASH OFFERS
  // A line held in any state, in the eviction buffer or with a request outstanding must be declined. After an
  // accept the line is outstanding under a txn_id of its own until the grant arrives.
  function void recv_stash_offer(fb_snp_flit_t snp);
    line_t line = snp.line;
    bit forced;
    bit accept;
    txn_t txn = '0;

    if (snp.fwd_agent != '0 || snp.fwd_txn_id != '0 || slot_is_backinv(snp.slot)) begin
      tb_fail($sformatf("agent %0d stash offer line 0x%0h with slot %0d and forward fields %0d/%0d", id, line, snp.slot,
                        snp.fwd_agent, snp.fwd_txn_id));
    end
    stash_offers++;
    offers_of[line] = offers_of.exists(line) ? offers_of[line] + 1 : 1;
    last_offer_op[line] = snp.opcode;
    last_offer_cycle = now;
    forced = state.exists(line) || evict_buf.exists(line) || line_txn.exists(line);
    if (forced) accept = 1'b0;
    else if (stash_always_decline) accept = 1'b0;
    else if (stash_always_accept) accept = 1'b1;
    else accept = fb_rand::percent(stash_accept_pct);
    if (accept && !free_txn(txn)) accept = 1'b0;

    model_check(fbm_stash_answer(id, int'(snp.slot), longint'(line), int'(accept), int'(txn)));
    if (accept) begin
      pending[txn] = new_entry(snp.opcode == SNP_STASH_UNIQUE ? REQ_STASH_ONCE_UNIQUE : REQ_STASH_ONCE_SHARED, line, txn);
      pending[txn].stash_grant = 1'b1;
      pending[txn].slot = snp.slot;
      line_txn[line] = txn;
      stash_accepts++;
      send_rsp(RSP_STASH_ACCEPT, snp.slot, txn, ST_I, ST_I);
    end else begin
      stash_declines++;
      if (forced) stash_forced_declines++;
      send_rsp(RSP_STASH_DECLINE, snp.slot, '0, ST_I, ST_I);
    end
  endfunction

  // RESPONSES
  function void recv_rsp(fb_rsp_flit_t rsp);
    txn_t txn = rsp.txn_id;
    line_t line;
    line_state_e held;

    model_check(fbm_rsp(id, int'(rsp.opcode), int'(rsp.txn_id), int'(rsp.state), int'(rsp.err), int'(rsp.qos),
                        int'(rsp.slot)));

    if (rsp.opcode == RSP_CREDIT_GRANT) begin
      credit_grants++;
      if (hold_grants) grants_held[rsp.qos]++;
      else resend(rsp.qos);
      return;
    end
    if (rsp.opcode == RSP_RETRY_ACK && pending.exists(txn)) retry_since[txn] = now;
    if (!pending.exists(txn)) begin
      tb_fail($sformatf("agent %0d response opcode %0d for unknown txn %0d", id, rsp.opcode, txn));
      return;
    end
    line = pending[txn].line;

    if (rsp.err) begin
      if (pending[txn].op inside {REQ_EVICT_CLEAN, REQ_EVICT_DIRTY} && evict_buf.exists(line)) evict_buf.delete(line);
      errors++;
      close(txn);
      return;
    end

    case (rsp.opcode)
      RSP_RETRY_ACK: begin
        pending[txn].retried = 1'b1;
        retries++;
      end
      RSP_COMP: begin
        case (pending[txn].op)
          REQ_EVICT_CLEAN, REQ_EVICT_DIRTY: begin
            evict_buf.delete(line);
            close(txn);
          end
          REQ_UPGRADE, REQ_STORE_EXCL: begin
            held = state_of(line);
            state[line] = (held inside {ST_O, ST_M} || rsp.state == ST_M) ? ST_M : ST_E;
            void'(store(line));
            if (pending[txn].op == REQ_STORE_EXCL) excl_ok++;
            last_grant_state[line] = rsp.state;
            last_grant_forwarded[line] = 1'b0;
            last_grant_data[line] = 1'b0;
            send_rsp(RSP_COMP_ACK, rsp.slot, txn, ST_I, ST_I);
            grants++;
            last_grant_cycle = now;
            close(txn);
          end
          REQ_WRITE_CLEAN: begin
            wclean_comps++;
            close(txn);
          end
          REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE: begin
            if (pending[txn].stash_grant) tb_fail($sformatf("agent %0d Comp for the txn of an accepted stash", id));
            close(txn);
          end
          default: tb_fail($sformatf("agent %0d Comp for op %0d", id, pending[txn].op));
        endcase
      end
      RSP_EXCL_FAIL: begin
        excl_fail++;
        close(txn);
      end
      RSP_COMP_DBID: begin
        if (pending[txn].op inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL} && hold_write_data) begin
          held_writes.push_back(txn);
          held_write_slot[txn] = rsp.slot;
          return;
        end
        if (pending[txn].op inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL}) begin
          model_check(fbm_write_data(id, int'(txn), pending[txn].wdata, pending[txn].wbe));
          send_line_be(DAT_WRITE_DATA, '0, txn, rsp.slot, ST_I, ST_I, pending[txn].wdata, pending[txn].wbe, 1'b0);
          writes++;
          close(txn);
          return;
        end
        if (pending[txn].op == REQ_ATOMIC) begin
          send_atomic(txn, rsp.slot);
          return;
        end
        if (pending[txn].op == REQ_WRITE_CLEAN) begin
          send_write_clean(txn, rsp.slot);
          return;
        end
        if (evict_buf[line].snooped) buffer_dbids++;
        model_check(fbm_data_out(id, longint'(line), DataEvict, evict_buf[line].data, int'(!evict_buf[line].snooped)));
        send_line(DAT_EVICT_DATA, '0, txn, rsp.slot, ST_I, ST_I, evict_buf[line].data, !evict_buf[line].snooped, 1'b0);
        evict_buf.delete(line);
        close(txn);
      end
      default: tb_fail($sformatf("agent %0d response opcode %0d", id, rsp.opcode));
    endcase
  endfunction

  // Data of the WriteUnique held longest since its CompDBID
  function bit release_oldest_write();
    txn_t txn;
    if (held_writes.size() == 0) return 1'b0;
    txn = held_writes.pop_front();
    model_check(fbm_write_data(id, int'(txn), pending[txn].wdata, pending[txn].wbe));
    send_line_be(DAT_WRITE_DATA, '0, txn, held_write_slot[txn], ST_I, ST_I, pending[txn].wdata, pending[txn].wbe,
                 1'b0);
    held_write_slot.delete(txn);
    writes++;
    close(txn);
    return 1'b1;
  endfunction

  // Data of every WriteUnique held since its CompDBID, in the order of the CompDBIDs
  function void release_writes();
    while (release_oldest_write()) ;
    hold_write_data = 1'b0;
  endfunction

  function void send_atomic(txn_t txn, slot_t slot);
    int size = pending[txn].atomic_dword ? 8 : 4;
    int offset = pending[txn].offset;
    bit [63:0] operand = '0;
    bit [63:0] swap = '0;
    for (int idx = 0; idx < size; idx++) begin
      operand[idx*8+:8] = pending[txn].wdata[(offset+idx)*8+:8];
      if (offset + size + idx < 64) swap[idx*8+:8] = pending[txn].wdata[(offset+size+idx)*8+:8];
    end
    model_check(fbm_atomic_data(id, int'(txn), longint'(operand), longint'(swap)));
    send_line_be(DAT_ATOMIC_DATA, '0, txn, slot, ST_I, ST_I, pending[txn].wdata, pending[txn].wbe, 1'b0);
  endfunction

  // The current line goes with the byte enables of the state held now, and the copy turns clean
  function void send_write_clean(txn_t txn, slot_t slot);
    line_t line = pending[txn].line;
    line_state_e held = state_of(line);
    line_data_t value = held == ST_I ? '0 : data[line];
    line_be_t be = held inside {ST_M, ST_O} ? '1 : '0;
    if (wclean_be_armed) begin
      be = wclean_be;
      wclean_be_armed = 1'b0;
    end
    wclean_dbids++;
    if (be == '0) wclean_clear++;
    wclean_state_at_dbid[line] = held;
    model_check(fbm_write_clean_data(id, int'(txn), value, be));
    send_line_be(DAT_EVICT_DATA, '0, txn, slot, ST_I, ST_I, value, be, 1'b0);
    if (held == ST_M) state[line] = ST_E;
    if (held == ST_O) state[line] = ST_S;
    close(txn);
  endfunction

  function void resend(class_t qos);
    fb_req_flit_t flit;
    foreach (pending[txn]) begin
      if (pending[txn].retried && pending[txn].qos == qos) begin
        pending[txn].retried = 1'b0;
        flit = '0;
        flit.opcode = pending[txn].op;
        flit.src = agent_t'(id);
        flit.txn_id = txn;
        flit.addr = {pending[txn].line, {LineOffW{1'b0}}};
        flit.qos = qos;
        flit.allow_retry = 1'b0;
        if (pending[txn].op == REQ_ATOMIC) begin
          flit.addr[LineOffW-1:0] = LineOffW'(pending[txn].offset);
          flit.atomic_op = pending[txn].atomic_op;
          flit.atomic_dword = pending[txn].atomic_dword;
        end
        flit.stash = pending[txn].stash;
        flit.stash_tgt = stash_tgt_t'(pending[txn].stash_tgt);
        if (retry_since.exists(txn)) begin
          if (now - retry_since[txn] > retry_wait_max) retry_wait_max = now - retry_since[txn];
          retry_since.delete(txn);
        end
        messages++;
        fabric.send_req(flit);
        return;
      end
    end
  endfunction

  function void use_grant(class_t qos);
    if (grants_held[qos] == 0) return;
    grants_held[qos]--;
    resend(qos);
  endfunction

  // DATA
  function void recv_dat(fb_dat_flit_t dat, bit forwarded);
    txn_t txn = dat.txn_id;
    line_t line;

    if (dat.opcode == DAT_ATOMIC_RESULT && !forwarded) begin
      recv_atomic_result(dat);
      return;
    end
    if (dat.opcode != DAT_COMP_DATA) begin
      tb_fail($sformatf("agent %0d got data opcode %0d", id, dat.opcode));
      return;
    end
    if (!pending.exists(txn)) begin
      tb_fail($sformatf("agent %0d got data for txn %0d with no request", id, txn));
      return;
    end
    if (pending[txn].flits[dat.flit_idx]) begin
      tb_fail($sformatf("agent %0d txn %0d got flit %0d twice", id, txn, dat.flit_idx));
      return;
    end
    if (pending[txn].stash_grant && (forwarded || dat.slot != pending[txn].slot || dat.be != '1)) begin
      tb_fail($sformatf("agent %0d txn %0d: stash data came %s with slot %0d (offer slot %0d) and byte enables %0h", id,
                        txn, forwarded ? "forwarded" : "from the home", dat.slot, pending[txn].slot, dat.be));
      return;
    end
    if (pending[txn].flits != 0 && (pending[txn].state != dat.state || pending[txn].slot != dat.slot ||
                                     pending[txn].forwarded != forwarded)) begin
      tb_fail($sformatf("agent %0d txn %0d flits disagree on state, slot or source", id, txn));
      return;
    end
    pending[txn].flits[dat.flit_idx] = 1'b1;
    pending[txn].data[dat.flit_idx*DataW+:DataW] = dat.data;
    pending[txn].state = dat.state;
    pending[txn].slot = dat.slot;
    pending[txn].forwarded = forwarded;
    pending[txn].err |= dat.err;
    if (pending[txn].flits != 2'b11) return;

    line = pending[txn].line;
    if (pending[txn].stash_grant) begin
      recv_stash_grant(txn, dat);
      return;
    end
    model_check(fbm_grant(id, int'(txn), int'(dat.state), pending[txn].data, int'(pending[txn].err), int'(forwarded)));
    if (dat.state == ST_I) begin
      state.delete(line);
      data.delete(line);
    end else begin
      state[line] = dat.state;
      data[line] = pending[txn].data;
    end
    last_grant_state[line] = dat.state;
    last_grant_forwarded[line] = forwarded;
    last_grant_data[line] = 1'b1;
    last_grant_err[line] = pending[txn].err;
    last_grant_cycle = now;
    grants++;
    if (pending[txn].op == REQ_STORE_EXCL) excl_ok++;
    if (pending[txn].op inside {REQ_READ_UNIQUE, REQ_UPGRADE, REQ_STORE_EXCL}) void'(store(line));
    if (pending[txn].op != REQ_READ_ONCE) send_rsp(RSP_COMP_ACK, dat.slot, txn, ST_I, ST_I);
    close(txn);
  endfunction

  function void recv_stash_grant(txn_t txn, fb_dat_flit_t dat);
    line_t line = pending[txn].line;
    model_check(fbm_stash_grant(id, int'(txn), int'(dat.state), pending[txn].data, int'(pending[txn].err)));
    if (dat.state == ST_I) begin
      tb_fail($sformatf("agent %0d line 0x%0h: stash granted state I", id, line));
      return;
    end
    state[line] = dat.state;
    data[line] = pending[txn].data;
    last_stash_state[line] = dat.state;
    last_stash_err[line] = pending[txn].err;
    last_stash_grant_cycle = now;
    stash_grants++;
    send_rsp(RSP_COMP_ACK, dat.slot, txn, ST_I, ST_I);
    close(txn);
  endfunction

  function void recv_atomic_result(fb_dat_flit_t dat);
    txn_t txn = dat.txn_id;
    if (!pending.exists(txn) || pending[txn].op != REQ_ATOMIC) begin
      tb_fail($sformatf("agent %0d got an atomic result for txn %0d with no atomic outstanding", id, txn));
      return;
    end
    if (pending[txn].flits[dat.flit_idx]) begin
      tb_fail($sformatf("agent %0d txn %0d got atomic result flit %0d twice", id, txn, dat.flit_idx));
      return;
    end
    pending[txn].flits[dat.flit_idx] = 1'b1;
    pending[txn].data[dat.flit_idx*DataW+:DataW] = dat.data;
    pending[txn].rbe[dat.flit_idx*BeW+:BeW] = dat.be;
    pending[txn].err |= dat.err;
    if (pending[txn].flits != 2'b11) return;
    model_check(fbm_atomic_result(id, int'(txn), pending[txn].data, pending[txn].rbe, int'(pending[txn].err)));
    last_atomic_err = pending[txn].err;
    atomics++;
    close(txn);
  endfunction

  // TRAFFIC
  function line_t pick_stable_line();
    line_t candidates[$];
    foreach (state[line]) begin
      if (!line_txn.exists(line)) candidates.push_back(line);
    end
    if (candidates.size() == 0) return '1;
    return candidates[fb_rand::below(candidates.size())];
  endfunction

  function void step_random();
    line_t line;
    if (ops_left == 0 || pending.num() >= max_outstanding) return;
    if (fb_rand::below(1000) >= rate_permille) return;
    line = lines[fb_rand::below(lines.size())];
    if (line_txn.exists(line)) return;
    ops_left--;
    if (knobs.stash_pct != 0 && fb_rand::percent(knobs.stash_pct)) begin
      step_stash(line);
      return;
    end
    if (knobs.wclean_pct != 0 && fb_rand::percent(knobs.wclean_pct) && step_write_clean()) return;

    if (!state.exists(line)) begin
      if (state.num() >= capacity) begin
        line = pick_stable_line();
        if (line != '1) void'(evict(line));
      end else if (fb_rand::percent(60)) begin
        void'(read_shared(line));
      end else begin
        void'(read_unique(line));
      end
      return;
    end

    case (state[line])
      ST_S, ST_O: begin
        if (fb_rand::percent(50)) void'(upgrade(line));
        else if (fb_rand::percent(50)) void'(evict(line));
      end
      default: begin
        if (fb_rand::percent(60)) void'(store(line));
        else void'(evict(line));
      end
    endcase
  endfunction

  // WriteClean of a dirty line that has no request in flight, if the agent holds one
  function bit step_write_clean();
    line_t candidates[$];
    foreach (state[line]) begin
      if (state[line] inside {ST_M, ST_O} && !line_txn.exists(line)) candidates.push_back(line);
    end
    if (candidates.size() == 0) return 1'b0;
    return write_clean(candidates[fb_rand::below(candidates.size())]);
  endfunction

  // A stash of the line to any agent of the test, itself included
  function void step_stash(line_t line);
    int unsigned target = fb_rand::below(knobs.agents);
    int unsigned pick = fb_rand::below(100);
    line_data_t value;
    line_be_t be;
    for (int idx = 0; idx < 8; idx++) value[idx*64+:64] = {16'(id), 16'h57a5, 32'(fb_rand::next())};
    be = {fb_rand::next(), fb_rand::next()};
    if (pick < 40) void'(write_stash(line, 1'b1, value, '1, target));
    else if (pick < 60) void'(write_stash(line, 1'b0, value, be, target));
    else if (pick < 80) void'(stash_once(line, 1'b0, target));
    else void'(stash_once(line, 1'b1, target));
  endfunction

  // Streaming reads of fresh lines, making room with clean evictions
  function void step_stream();
    line_t line;
    if (ops_left == 0) return;
    if (state.num() + pending.num() >= capacity) begin
      line = pick_stable_line();
      if (line != '1) void'(evict(line));
      return;
    end
    if (pending.num() >= max_outstanding) return;
    if (read_shared(stream_next)) begin
      stream_next += stream_stride;
      ops_left--;
    end
  endfunction

  // Every request type at low rates on top of the random cache traffic
  function bit excl_in_flight();
    foreach (pending[txn]) begin
      if (pending[txn].op inside {REQ_READ_EXCL, REQ_STORE_EXCL}) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void step_mixed();
    line_t line;
    int unsigned pick;
    line_data_t value;
    line_be_t be;
    if (ops_left == 0 || pending.num() >= max_outstanding) return;
    if (fb_rand::below(1000) >= rate_permille) return;
    pick = fb_rand::below(100);
    if (pick < 55) begin
      step_random_forced();
      return;
    end
    line = lines[fb_rand::below(lines.size())];
    if (line_txn.exists(line)) return;
    ops_left--;
    for (int idx = 0; idx < 8; idx++) value[idx*64+:64] = {16'(id), 16'hc0de, 32'(fb_rand::next())};
    be = {fb_rand::next(), fb_rand::next()};
    if (pick < 62) begin
      if (!state.exists(line)) void'(read_once(line));
    end else if (pick < 68) begin
      if (!state.exists(line)) void'(write_unique(line, fb_rand::percent(50), value, be));
    end else if (pick < 73) begin
      void'(clean_shared(line));
    end else if (pick < 78) begin
      void'(clean_invalid(line));
    end else if (pick < 88) begin
      if (excl_in_flight()) return;
      if (excl_tried && !line_txn.exists(excl_line) && fb_rand::percent(60)) void'(store_excl(excl_line));
      else void'(read_excl(line));
    end else if (knobs.mixed_atomics) begin
      void'(atomic(line, atomic_op_e'(fb_rand::below(7)), fb_rand::percent(50), 16 * fb_rand::below(4),
                   fb_rand::next(), fb_rand::next()));
    end
  endfunction

  function void step_random_forced();
    int unsigned keep = rate_permille;
    rate_permille = 1000;
    step_random();
    rate_permille = keep;
  endfunction

  function void step();
    case (mode)
      MODE_RANDOM: step_random();
      MODE_STREAM: step_stream();
      MODE_MIXED: step_mixed();
      default: ;
    endcase
  endfunction

  // Evict every line that has no request in flight
  function void flush_some();
    line_t held[$];
    foreach (state[line]) held.push_back(line);
    foreach (held[idx]) begin
      if (!line_txn.exists(held[idx])) void'(evict(held[idx]));
    end
  endfunction
endclass
