class fb_axi_mem;
  typedef struct {
    logic [AxiIdW-1:0] id;
    line_t line;
    longint unsigned due;
    bit [DataW-1:0] beat[2];
    bit err;
  } read_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    line_t line;
  } addr_t;

  typedef struct {
    bit [DataW-1:0] data;
    bit [AxiStrbW-1:0] strb;
    bit last;
  } beat_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    line_t line;
    longint unsigned due;
    beat_t beat[2];
    bit err;
  } write_t;

  virtual fb_tb_if vif;
  fb_knobs knobs;

  read_t reads[$];
  read_t r_cur;
  bit r_active = 1'b0;
  int r_beat = 0;

  addr_t aw_queue[$];
  beat_t w_queue[$];
  write_t writes[$];
  write_t b_cur;
  bit b_active = 1'b0;
  int unsigned line_writes[line_t];  // writes from AW until B

  bit hold_wready = 1'b0;
  longint unsigned r_not_before = 0;  // no R burst starts before this cycle
  longint unsigned b_not_before = 0;  // no B response starts before this cycle
  int unsigned rd_err_next = 0;  // the next reads answer SLVERR
  int unsigned wr_err_next = 0;  // the next writes answer SLVERR
  bit fail_lines[line_t];  // every read of these lines answers SLVERR with the data inverted
  int unsigned reads_done = 0;
  int unsigned ar_count = 0;  // AR handshakes
  int unsigned writes_done = 0;
  int unsigned beats_r = 0;
  longint unsigned last_activity = 0;
  longint unsigned first_ar_cycle = 0;
  bit watch_ar = 1'b0;

  function new(virtual fb_tb_if vif, fb_knobs knobs);
    this.vif = vif;
    this.knobs = knobs;
  endfunction

  // Completed bursts reach memory even when the slice is reset, the rest are dropped
  function void reset();
    while (aw_queue.size() != 0 && w_queue.size() >= 2) pair_write();
    foreach (writes[idx]) commit(writes[idx]);
    if (b_active) commit(b_cur);
    reads.delete();
    aw_queue.delete();
    w_queue.delete();
    writes.delete();
    line_writes.delete();
    r_active = 1'b0;
    b_active = 1'b0;
  endfunction

  function bit idle();
    return reads.size() == 0 && !r_active && aw_queue.size() == 0 && w_queue.size() == 0 && writes.size() == 0 &&
        !b_active;
  endfunction

  function longint unsigned latency();
    return longint'(fb_rand::range(knobs.mem_lat_min, knobs.mem_lat_max));
  endfunction

  function bit ready();
    return knobs.axi_ready_pct >= 100 || fb_rand::percent(knobs.axi_ready_pct);
  endfunction

  function void commit(write_t wr);
    for (int beat = 0; beat < 2; beat++) begin
      fbm_mem_write(longint'(wr.line), beat, wr.beat[beat].data, int'(wr.beat[beat].strb));
    end
  endfunction

  // Reads leave in any order across ids, in order within one id
  function int pick_read();
    int ready_idx[$];
    bit older_same_id;
    foreach (reads[idx]) begin
      if (reads[idx].due > now) continue;
      older_same_id = 1'b0;
      for (int prev = 0; prev < idx; prev++) begin
        if (reads[prev].id == reads[idx].id) older_same_id = 1'b1;
      end
      if (!older_same_id) ready_idx.push_back(idx);
    end
    if (ready_idx.size() == 0) return -1;
    return ready_idx[fb_rand::below(ready_idx.size())];
  endfunction

  function int pick_write();
    int ready_idx[$];
    bit older_same_id;
    foreach (writes[idx]) begin
      if (writes[idx].due > now) continue;
      older_same_id = 1'b0;
      for (int prev = 0; prev < idx; prev++) begin
        if (writes[prev].id == writes[idx].id) older_same_id = 1'b1;
      end
      if (!older_same_id) ready_idx.push_back(idx);
    end
    if (ready_idx.size() == 0) return -1;
    return ready_idx[fb_rand::below(ready_idx.size())];
  endfunction

  function void drive_idle();
    vif.arready = 1'b0;
    vif.awready = 1'b0;
    vif.wready = 1'b0;
    vif.rvalid = 1'b0;
    vif.rlast = 1'b0;
    vif.rid = '0;
    vif.rdata = '0;
    vif.rresp = '0;
    vif.bvalid = 1'b0;
    vif.bid = '0;
    vif.bresp = '0;
  endfunction

  // DRIVE
  function void drive();
    int idx;
    vif.arready = ready();
    vif.awready = ready();
    vif.wready = !hold_wready && ready();

    if (!r_active && now >= r_not_before) begin
      idx = pick_read();
      if (idx >= 0) begin
        r_cur = reads[idx];
        reads.delete(idx);
        r_active = 1'b1;
        r_beat = 0;
      end
    end
    vif.rvalid = r_active;
    vif.rid = r_active ? r_cur.id : '0;
    vif.rdata = r_active ? r_cur.beat[r_beat] : '0;
    vif.rresp = r_active && r_cur.err ? 2'b10 : 2'b00;
    vif.rlast = r_active && r_beat == 1;

    if (!b_active && now >= b_not_before) begin
      idx = pick_write();
      if (idx >= 0) begin
        b_cur = writes[idx];
        writes.delete(idx);
        b_active = 1'b1;
      end
    end
    vif.bvalid = b_active;
    vif.bid = b_active ? b_cur.id : '0;
    vif.bresp = b_active && b_cur.err ? 2'b10 : 2'b00;
  endfunction

  function void pair_write();
    write_t wr;
    addr_t aw = aw_queue.pop_front();
    wr.id = aw.id;
    wr.line = aw.line;
    wr.beat[0] = w_queue.pop_front();
    wr.beat[1] = w_queue.pop_front();
    wr.due = now + latency();
    wr.err = knobs.axi_wr_err_pct != 0 && fb_rand::percent(knobs.axi_wr_err_pct);
    if (wr_err_next != 0) begin
      wr.err = 1'b1;
      wr_err_next--;
    end
    if (wr.beat[0].last || !wr.beat[1].last) tb_fail("AXI write burst with WLAST on the wrong beat");
    writes.push_back(wr);
  endfunction

  function void check_burst(string channel, logic [AxiAddrW-1:0] addr, logic [7:0] len, logic [2:0] size,
                            logic [1:0] burst);
    if (addr[LineOffW-1:0] != 0 || len != 8'd1 || size != 3'd5 || burst != 2'b01) begin
      tb_fail($sformatf("AXI %s burst addr 0x%0h len %0d size %0d burst %0d is not one 64-byte line", channel, addr, len,
                        size, burst));
    end
  endfunction

  // Data that differs from memory in every bit, so that a write built from a failed read shows in the image
  function void fail_listed(ref read_t rd);
    if (!fail_lines.exists(rd.line)) return;
    rd.err = 1'b1;
    rd.beat[0] = ~rd.beat[0];
    rd.beat[1] = ~rd.beat[1];
  endfunction

  // SAMPLE
  function void sample();
    read_t rd;
    addr_t aw;
    beat_t wbeat;
    line_t line;
    bit [DataW-1:0] beat_data;

    if (vif.arvalid && watch_ar && first_ar_cycle == 0) first_ar_cycle = now;

    if (vif.arvalid && vif.arready) begin
      check_burst("read", vif.araddr, vif.arlen, vif.arsize, vif.arburst);
      line = paddr_line(vif.araddr);
      if (fbm_link_remote(longint'(line)) != 0) tb_error($sformatf("AXI read of remote line 0x%0h", line));
      if (line_writes.exists(line)) tb_fail($sformatf("AXI read of line 0x%0h while a write to it is outstanding", line));
      rd.id = vif.arid;
      rd.line = line;
      rd.due = now + latency();
      rd.err = knobs.axi_rd_err_pct != 0 && fb_rand::percent(knobs.axi_rd_err_pct);
      if (rd_err_next != 0) begin
        rd.err = 1'b1;
        rd_err_next--;
      end
      fbm_mem_read(longint'(line), 0, beat_data);
      rd.beat[0] = beat_data;
      fbm_mem_read(longint'(line), 1, beat_data);
      rd.beat[1] = beat_data;
      fail_listed(rd);
      reads.push_back(rd);
      ar_count++;
      if (knobs.verbose != 0) $display("%0d AR id %0d line 0x%0h", now, rd.id, line);
      last_activity = now;
    end

    if (vif.rvalid && vif.rready) begin
      if (knobs.verbose != 0) $display("%0d R id %0d beat %0d resp %0d", now, vif.rid, r_beat, vif.rresp);
      beats_r++;
      last_activity = now;
      if (r_beat == 1) begin
        r_active = 1'b0;
        reads_done++;
      end else begin
        r_beat = 1;
      end
    end

    if (vif.awvalid && vif.awready) begin
      check_burst("write", vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
      aw.id = vif.awid;
      aw.line = paddr_line(vif.awaddr);
      if (line_writes.exists(aw.line)) begin
        tb_fail($sformatf("AXI second write to line 0x%0h while one is outstanding", aw.line));
      end
      line_writes[aw.line] = 1;
      if (knobs.verbose != 0) $display("%0d AW id %0d line 0x%0h", now, aw.id, aw.line);
      aw_queue.push_back(aw);
      last_activity = now;
    end

    if (vif.wvalid && vif.wready) begin
      wbeat.data = vif.wdata;
      wbeat.strb = vif.wstrb;
      wbeat.last = vif.wlast;
      w_queue.push_back(wbeat);
      last_activity = now;
    end
    while (aw_queue.size() != 0 && w_queue.size() >= 2) pair_write();

    if (vif.bvalid && vif.bready) begin
      if (knobs.verbose != 0) $display("%0d B id %0d resp %0d", now, vif.bid, vif.bresp);
      commit(b_cur);
      line_writes.delete(b_cur.line);
      b_active = 1'b0;
      writes_done++;
      last_activity = now;
    end
  endfunction
endclass
