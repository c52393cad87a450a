module tb_mem_if;
  import fb_pkg::*;

  localparam int unsigned MaxErrors = 40;
  localparam int unsigned ReadSlots = TrkEntries * 2 / 3;  // the other tracker slots write on port 0
  localparam int unsigned LinePool = 12;
  localparam longint unsigned CycleLimit = 400000;
  localparam longint unsigned StallLimit = 5000;
  localparam int unsigned AwAheadMax = 6;  // AW handshakes ahead of WLAST handshakes
  localparam int unsigned AwAheadNoRead = 4;  // the same while the data buffer refuses W reads

  typedef logic [2*DataW-1:0] line_data_t;
  typedef logic [2*BeW-1:0] line_be_t;

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  longint unsigned now = 0;  // rising edges so far

  always #5 clk_i = ~clk_i;

  always @(posedge clk_i) now <= now + 1;

  // DUT PORTS
  logic rd_valid_i = 1'b0;
  mem_read_t rd_i = '0;
  logic rd_ready_o;
  logic cancel_valid_i = 1'b0;
  slot_t cancel_slot_i = '0;
  logic rd_done_valid_o;
  slot_t rd_done_slot_o;
  logic rd_done_err_o;
  logic rd_done_dropped_o;
  logic buf_wr_valid_o;
  slot_t buf_wr_slot_o;
  logic buf_wr_beat_o;
  data_t buf_wr_data_o;
  logic [1:0] wr_valid_i = '0;
  mem_write_t [1:0] wr_i = '0;
  logic [1:0] wr_ready_o;
  logic wr_done_valid_o;
  slot_t wr_done_slot_o;
  logic buf_rd_valid_o;
  slot_t buf_rd_slot_o;
  logic buf_rd_beat_o;
  logic buf_rd_ready_i = 1'b1;
  logic buf_rd_data_valid_i = 1'b0;
  data_t buf_rd_data_i = '0;
  be_t buf_rd_strb_i = '0;
  logic [AxiIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready = 1'b1;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready = 1'b1;
  logic [AxiIdW-1:0] bid = '0;
  logic [1:0] bresp = '0;
  logic bvalid = 1'b0;
  logic bready;
  logic [AxiIdW-1:0] arid;
  logic [AxiAddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic arready = 1'b1;
  logic [AxiIdW-1:0] rid = '0;
  logic [AxiDataW-1:0] rdata = '0;
  logic [1:0] rresp = '0;
  logic rlast = 1'b0;
  logic rvalid = 1'b0;
  logic rready;
  logic idle_o;
  err_event_t err_o;
  perf_vec_t perf_o;

  fb_mem_if u_dut (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .rd_valid_i         (rd_valid_i),
    .rd_i               (rd_i),
    .rd_ready_o         (rd_ready_o),
    .cancel_valid_i     (cancel_valid_i),
    .cancel_slot_i      (cancel_slot_i),
    .rd_done_valid_o    (rd_done_valid_o),
    .rd_done_slot_o     (rd_done_slot_o),
    .rd_done_err_o      (rd_done_err_o),
    .rd_done_dropped_o  (rd_done_dropped_o),
    .buf_wr_valid_o     (buf_wr_valid_o),
    .buf_wr_slot_o      (buf_wr_slot_o),
    .buf_wr_beat_o      (buf_wr_beat_o),
    .buf_wr_data_o      (buf_wr_data_o),
    .wr_valid_i         (wr_valid_i),
    .wr_i               (wr_i),
    .wr_ready_o         (wr_ready_o),
    .wr_done_valid_o    (wr_done_valid_o),
    .wr_done_slot_o     (wr_done_slot_o),
    .buf_rd_valid_o     (buf_rd_valid_o),
    .buf_rd_slot_o      (buf_rd_slot_o),
    .buf_rd_beat_o      (buf_rd_beat_o),
    .buf_rd_ready_i     (buf_rd_ready_i),
    .buf_rd_data_valid_i(buf_rd_data_valid_i),
    .buf_rd_data_i      (buf_rd_data_i),
    .buf_rd_strb_i      (buf_rd_strb_i),
    .m_axi_awid_o       (awid),
    .m_axi_awaddr_o     (awaddr),
    .m_axi_awlen_o      (awlen),
    .m_axi_awsize_o     (awsize),
    .m_axi_awburst_o    (awburst),
    .m_axi_awlock_o     (awlock),
    .m_axi_awcache_o    (awcache),
    .m_axi_awprot_o     (awprot),
    .m_axi_awqos_o      (awqos),
    .m_axi_awvalid_o    (awvalid),
    .m_axi_awready_i    (awready),
    .m_axi_wdata_o      (wdata),
    .m_axi_wstrb_o      (wstrb),
    .m_axi_wlast_o      (wlast),
    .m_axi_wvalid_o     (wvalid),
    .m_axi_wready_i     (wready),
    .m_axi_bid_i        (bid),
    .m_axi_bresp_i      (bresp),
    .m_axi_bvalid_i     (bvalid),
    .m_axi_bready_o     (bready),
    .m_axi_arid_o       (arid),
    .m_axi_araddr_o     (araddr),
    .m_axi_arlen_o      (arlen),
    .m_axi_arsize_o     (arsize),
    .m_axi_arburst_o    (arburst),
    .m_axi_arlock_o     (arlock),
    .m_axi_arcache_o    (arcache),
    .m_axi_arprot_o     (arprot),
    .m_axi_arqos_o      (arqos),
    .m_axi_arvalid_o    (arvalid),
    .m_axi_arready_i    (arready),
    .m_axi_rid_i        (rid),
    .m_axi_rdata_i      (rdata),
    .m_axi_rresp_i      (rresp),
    .m_axi_rlast_i      (rlast),
    .m_axi_rvalid_i     (rvalid),
    .m_axi_rready_o     (rready),
    .idle_o             (idle_o),
    .err_o              (err_o),
    .perf_o             (perf_o)
  );

  // ERRORS
  int errors = 0;
  string first_error = "";
  string test_name = "mem_if_random";
  string label = "";  // name in the pass line, the test name unless given

  function automatic void fail(string what);
    string text = $sformatf("cycle %0d: %s", now, what);
    if (errors == 0) first_error = text;
    errors++;
    if (errors <= MaxErrors) $display("ERROR: %s", text);
  endfunction

  // MEMORY AND DATA BUFFER MODELS
  line_data_t memory[line_t];
  line_data_t buffer_data[NumSlots];
  line_be_t buffer_be[NumSlots];

  function automatic line_data_t initial_line(line_t line);
    line_data_t value;
    for (int word = 0; word < 16; word++) value[word*32+:32] = (32'(line) * 32'h9e37_79b9) ^ (word << 20);
    return value;
  endfunction

  function automatic line_data_t memory_line(line_t line);
    if (!memory.exists(line)) memory[line] = initial_line(line);
    return memory[line];
  endfunction

  function automatic line_t make_line(int unsigned index);
    return line_t'(64'h2_0000 + 64'(index) * 64'h1_0040);
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int word = 0; word < 16; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  // BOOKKEEPING
  typedef struct {
    bit pending;  // accepted, no completion yet
    line_t line;
    bit spec;
    bit cancelled;
    longint unsigned cancel_cycle;
    bit issued;  // AR handshake seen
    bit [1:0] beats_sent;
    longint unsigned beat_cycle[2];
    bit [1:0] beats_written;
    bit err;
    line_data_t data;  // line as memory held it at the AR handshake
    longint unsigned accept_cycle;
    longint unsigned issue_cycle;
    longint unsigned ar_first;  // first edge with ARVALID up for the read
    bit done;
    bit dropped;
  } read_t;

  typedef struct {
    slot_t slot;
    line_t line;
    bit strobed;
    longint unsigned accept_cycle;
    bit issued;
    int index;  // write-table id from AW
    bit w_done;  // wr_done seen
    line_data_t w_data;
    line_be_t w_strb;
    bit b_allowed;
    longint unsigned b_due;
    bit b_seen;
    longint unsigned b_cycle;
  } write_t;

  read_t reads[TrkEntries];
  write_t writes[$];
  int by_index[WriteTableEntries];
  int b_sent = -1;  // write whose B is on the bus this cycle

  // W beats of the burst on the bus, and finished bursts waiting for wr_done
  line_data_t w_cur_data;
  line_be_t w_cur_strb;
  bit w_cur_first = 1'b0;
  line_data_t w_fin_data[$];
  line_be_t w_fin_strb[$];

  // Expected totals and events
  int unsigned spec_accepts = 0;
  int unsigned cancels_hit = 0;
  int unsigned ar_count = 0;
  int unsigned aw_count = 0;
  int unsigned w_beat_count = 0;
  int unsigned wlast_count = 0;
  int unsigned aw_slots[$];  // slot of every AW handshake, in bus order
  longint unsigned aw_cycles[$];
  longint unsigned wlast_cycles[$];
  int unsigned done_slots[$];  // slot of every wr_done, in order
  bit aw_ahead_failed = 1'b0;
  int unsigned perf_counts[NumPerfEvents];
  line_t read_err_lines[$];  // must be logged
  line_t read_err_optional[$];  // errors of dropped reads, which may be logged
  line_t write_err_lines[$];
  int unsigned cancel_with_beat = 0;  // cancels in the cycle of a beat of the same slot
  longint unsigned last_progress = 0;

  // Tracker-side liveness, for the traffic rules of the random test
  bit read_live[line_t];
  int write_live[line_t];
  bit slot_live[NumSlots];

  function automatic int first_unissued_write(line_t line);
    foreach (writes[k]) if (!writes[k].issued && writes[k].line == line) return k;
    return -1;
  endfunction

  function automatic int live_write_of_slot(slot_t slot);
    foreach (writes[k]) if (!writes[k].w_done && writes[k].slot == slot) return k;
    return -1;
  endfunction

  // AXI slave knobs and state
  typedef struct {
    int unsigned slot;
    longint unsigned due;
  } r_job_t;

  r_job_t r_due[$];
  bit r_auto = 1'b1;  // the slave answers reads by itself
  bit cancel_auto = 1'b1;  // cancels come from cancel_jobs, not from the test steps
  bit b_auto = 1'b1;
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned buf_ready_pct = 100;
  int unsigned r_lat_min = 4;
  int unsigned r_lat_max = 4;
  int unsigned b_lat_min = 4;
  int unsigned b_lat_max = 4;
  int unsigned r_err_permille = 0;
  int unsigned b_err_permille = 0;
  int r_slot = -1;  // read whose second beat is owed
  int unsigned w_pass = 0;  // W beats let through while w_ready_pct is 0
  bit buf_answer = 1'b0;
  slot_t buf_answer_slot;
  logic buf_answer_beat;

  // Tracker-side requests
  mem_read_t read_jobs[$];
  mem_write_t write_jobs[2][$];
  bit wr_taken[2];
  typedef struct {
    slot_t slot;
    longint unsigned at;
  } cancel_job_t;
  cancel_job_t cancel_jobs[$];

  // AXI-side record of line writes, kept apart from the tracker-side bookkeeping: AW ids and W bursts
  // paired in order, the W data of one line under test in bus order, and memory as B responses land it
  int unsigned aw_ids[$];
  line_t aw_lines[$];
  line_data_t w_bursts[$];
  line_be_t w_burst_strbs[$];
  line_data_t w_cur_axi_data;
  line_be_t w_cur_axi_strb;
  bit w_cur_axi_first = 1'b0;
  line_t id_line[WriteTableEntries];
  line_data_t id_data[WriteTableEntries];
  line_be_t id_strb[WriteTableEntries];
  line_data_t axi_memory[line_t];
  line_t order_line = '1;
  line_data_t order_history[$];

  function automatic void record_axi_writes();
    if (awvalid && awready) begin
      aw_ids.push_back(int'(awid));
      aw_lines.push_back(awaddr[AxiAddrW-1:LineOffW]);
    end
    if (wvalid && wready) begin
      if (!w_cur_axi_first) begin
        w_cur_axi_data[DataW-1:0] = wdata;
        w_cur_axi_strb[BeW-1:0] = wstrb;
        w_cur_axi_first = 1'b1;
      end else begin
        w_cur_axi_data[2*DataW-1:DataW] = wdata;
        w_cur_axi_strb[2*BeW-1:BeW] = wstrb;
        w_bursts.push_back(w_cur_axi_data);
        w_burst_strbs.push_back(w_cur_axi_strb);
        w_cur_axi_first = 1'b0;
      end
    end
    while (aw_ids.size() != 0 && w_bursts.size() != 0) begin
      int unsigned id = aw_ids.pop_front();
      line_t line = aw_lines.pop_front();
      if (id < WriteTableEntries) begin
        id_line[id] = line;
        id_data[id] = w_bursts[0];
        id_strb[id] = w_burst_strbs[0];
      end
      if (line == order_line) order_history.push_back(w_bursts[0]);
      void'(w_bursts.pop_front());
      void'(w_burst_strbs.pop_front());
    end
    if (bvalid && bready && int'(bid) < WriteTableEntries) begin
      line_t line = id_line[bid];
      line_data_t value = axi_memory.exists(line) ? axi_memory[line] : initial_line(line);
      for (int byte_index = 0; byte_index < 2 * BeW; byte_index++) begin
        if (id_strb[bid][byte_index]) value[byte_index*8+:8] = id_data[bid][byte_index*8+:8];
      end
      axi_memory[line] = value;
    end
  endfunction

  // MONITOR
  // Takes every handshake of the cycle that ends at this edge
  always @(posedge clk_i) begin
    if (rst_ni) begin
      monitor();
      record_axi_writes();
    end
  end

  function automatic void monitor();
    // Read accepted
    if (rd_valid_i && rd_ready_o) begin
      if (reads[rd_i.slot].pending) fail($sformatf("read accepted for busy slot %0d", rd_i.slot));
      reads[rd_i.slot] = '{pending: 1'b1, line: rd_i.line, spec: rd_i.spec, accept_cycle: now, default: '0};
      if (rd_i.spec) spec_accepts++;
    end

    // Cancel
    if (cancel_valid_i && reads[cancel_slot_i].pending && !reads[cancel_slot_i].cancelled) begin
      reads[cancel_slot_i].cancelled = 1'b1;
      reads[cancel_slot_i].cancel_cycle = now;
      cancels_hit++;
      if (rvalid && rid == AxiIdW'(cancel_slot_i)) cancel_with_beat++;
    end

    // AR: no write to the line taken before the cycle in which the read was loaded into AR, one cycle ahead
    // of ARVALID, may still wait for its B. A write taken in that same cycle may go either way.
    if (arvalid && int'(arid) < TrkEntries && reads[arid].pending && reads[arid].ar_first == 0) begin
      reads[arid].ar_first = now;
      foreach (writes[k]) begin
        if (writes[k].line == reads[arid].line && writes[k].accept_cycle < now - 1 &&
            (!writes[k].b_seen || writes[k].b_cycle > now - 1)) begin
          fail($sformatf("read of slot %0d issued to line 0x%0h while the write of slot %0d has no B", arid,
                         reads[arid].line, writes[k].slot));
        end
      end
    end

    // AR handshake
    if (arvalid && arready) begin
      int unsigned slot = int'(arid);
      ar_count++;
      if (arlen != 8'd1 || arsize != 3'd5 || arburst != 2'b01 || arlock || arcache != 4'b0011 || arprot != 3'b000 ||
          arqos != 4'd0) begin
        fail("AR attributes differ from one 64-byte INCR burst with the fixed cache, protection and QoS values");
      end
      if (slot >= TrkEntries || !reads[slot].pending || reads[slot].issued) begin
        fail($sformatf("AR for slot %0d, which has no read waiting", slot));
      end else begin
        if (araddr != {reads[slot].line, 6'd0}) fail($sformatf("AR address 0x%0h for slot %0d", araddr, slot));
        reads[slot].issued = 1'b1;
        reads[slot].issue_cycle = now;
        reads[slot].data = memory_line(reads[slot].line);
        r_due.push_back('{slot: slot, due: now + r_latency()});
      end
    end

    // R beat
    if (rvalid) begin
      if (!rready) fail("RREADY low");
      reads[rid].beats_sent[rlast] = 1'b1;
      reads[rid].beat_cycle[rlast] = now;
      if (rresp[1]) reads[rid].err = 1'b1;
    end

    // Read data to the buffer: in beat order, the line memory returned, nothing at or after a cancel
    if (buf_wr_valid_o) begin
      int unsigned slot = int'(buf_wr_slot_o);
      if (slot >= TrkEntries || !reads[slot].pending || !reads[slot].issued) begin
        fail($sformatf("buffer write for slot %0d with no read issued", slot));
      end else begin
        if (reads[slot].cancelled && reads[slot].beat_cycle[buf_wr_beat_o] >= reads[slot].cancel_cycle) begin
          fail($sformatf("buffer write of beat %0d for slot %0d, taken on R at or after its cancel at cycle %0d",
                         buf_wr_beat_o, slot, reads[slot].cancel_cycle));
        end
        if (reads[slot].beats_written[buf_wr_beat_o] || (buf_wr_beat_o && !reads[slot].beats_written[0])) begin
          fail($sformatf("buffer write of beat %0d for slot %0d out of order", buf_wr_beat_o, slot));
        end
        if (buf_wr_data_o != reads[slot].data[buf_wr_beat_o*DataW+:DataW]) begin
          fail($sformatf("buffer write of beat %0d for slot %0d differs from the memory line", buf_wr_beat_o, slot));
        end
        reads[slot].beats_written[buf_wr_beat_o] = 1'b1;
      end
    end

    // Read completion, once per read, dropped exactly when it was cancelled
    if (rd_done_valid_o) begin
      int unsigned slot = int'(rd_done_slot_o);
      last_progress = now;
      if (slot >= TrkEntries || !reads[slot].pending) begin
        fail($sformatf("completion for slot %0d with no read", slot));
      end else begin
        read_t read = reads[slot];
        if (rd_done_dropped_o != read.cancelled) begin
          fail($sformatf("completion of slot %0d dropped=%0d, cancelled=%0d", slot, rd_done_dropped_o,
                         read.cancelled));
        end
        if (read.issued && read.beats_sent != 2'b11) begin
          fail($sformatf("completion of slot %0d before both R beats", slot));
        end
        if (!read.issued && !read.cancelled) fail($sformatf("completion of slot %0d, which was never issued", slot));
        if (!read.cancelled && read.beats_written != 2'b11) begin
          fail($sformatf("completion of slot %0d with beats %b written to the buffer", slot, read.beats_written));
        end
        if (!rd_done_dropped_o && rd_done_err_o != read.err) begin
          fail($sformatf("completion of slot %0d err=%0d, R beats had err=%0d", slot, rd_done_err_o, read.err));
        end
        if (read.err && !read.cancelled) read_err_lines.push_back(read.line);
        if (read.err && read.cancelled) read_err_optional.push_back(read.line);
        reads[slot].pending = 1'b0;
        reads[slot].done = 1'b1;
        reads[slot].dropped = rd_done_dropped_o;
        read_live.delete(read.line);
        slot_live[slot] = 1'b0;
      end
    end

    // Write accepted
    for (int port = 0; port < 2; port++) begin
      if (wr_valid_i[port] && wr_ready_o[port]) begin
        write_t write = '{slot: wr_i[port].slot, line: wr_i[port].line, strobed: wr_i[port].strobed, accept_cycle: now,
                          index: -1, default: '0};
        if (live_write_of_slot(write.slot) >= 0) fail($sformatf("write accepted for busy slot %0d", write.slot));
        writes.push_back(write);
        wr_taken[port] = 1'b1;
      end
    end

    // AW: the oldest waiting write of the line (port 0 first in a cycle), and no other write of the line issued
    // without its B
    if (awvalid && awready) begin
      line_t line = awaddr[AxiAddrW-1:LineOffW];
      int k = first_unissued_write(line);
      aw_count++;
      aw_cycles.push_back(now);
      if (awlen != 8'd1 || awsize != 3'd5 || awburst != 2'b01 || awlock || awcache != 4'b0011 || awprot != 3'b000 ||
          awqos != 4'd0 || awaddr[LineOffW-1:0] != '0) begin
        fail("AW attributes differ from one 64-byte INCR burst with the fixed cache, protection and QoS values");
      end
      if (k < 0) begin
        fail($sformatf("AW for line 0x%0h, which has no write waiting", line));
      end else begin
        foreach (writes[other]) begin
          if (other != k && writes[other].line == line && writes[other].issued && !writes[other].b_seen) begin
            fail($sformatf("write of slot %0d issued to line 0x%0h while the write of slot %0d has no B",
                           writes[k].slot, line, writes[other].slot));
          end
        end
        if (int'(awid) >= WriteTableEntries || by_index[awid] >= 0) fail($sformatf("AW id %0d in use", awid));
        writes[k].issued = 1'b1;
        writes[k].index = int'(awid);
        aw_slots.push_back(int'(writes[k].slot));
        if (int'(awid) < WriteTableEntries) by_index[awid] = k;
      end
    end

    // AW ahead of WLAST
    if (wvalid && wready) begin
      w_beat_count++;
      if (w_pass != 0) w_pass--;
      if (wlast) begin
        wlast_count++;
        wlast_cycles.push_back(now);
      end
    end
    if (aw_count > wlast_count + AwAheadMax && !aw_ahead_failed) begin
      fail($sformatf("%0d AW handshakes against %0d WLAST handshakes, more than %0d ahead", aw_count, wlast_count,
                     AwAheadMax));
      aw_ahead_failed = 1'b1;
    end

    // W beats, two per burst, data and strobes checked when wr_done names the slot
    if (wvalid && wready) begin
      if (!w_cur_first) begin
        if (wlast) fail("W burst of one beat");
        w_cur_data[DataW-1:0] = wdata;
        w_cur_strb[BeW-1:0] = wstrb;
        w_cur_first = 1'b1;
      end else begin
        if (!wlast) fail("W burst longer than two beats");
        w_cur_data[2*DataW-1:DataW] = wdata;
        w_cur_strb[2*BeW-1:BeW] = wstrb;
        w_fin_data.push_back(w_cur_data);
        w_fin_strb.push_back(w_cur_strb);
        w_cur_first = 1'b0;
      end
    end

    if (wr_done_valid_o) begin
      int k = live_write_of_slot(wr_done_slot_o);
      line_be_t want_strb;
      last_progress = now;
      done_slots.push_back(int'(wr_done_slot_o));
      if (k < 0 || w_fin_data.size() == 0) begin
        fail($sformatf("wr_done for slot %0d with no write whose W burst ended", wr_done_slot_o));
      end else begin
        want_strb = writes[k].strobed ? buffer_be[writes[k].slot] : '1;
        if (w_fin_data[0] != buffer_data[writes[k].slot]) fail($sformatf("W data of slot %0d", writes[k].slot));
        if (w_fin_strb[0] != want_strb) fail($sformatf("W strobes of slot %0d", writes[k].slot));
        writes[k].w_data = w_fin_data.pop_front();
        writes[k].w_strb = w_fin_strb.pop_front();
        writes[k].w_done = 1'b1;
        if (write_live.exists(writes[k].line)) write_live[writes[k].line]--;
        slot_live[writes[k].slot] = 1'b0;
      end
    end

    // B: the write lands in memory
    if (bvalid) begin
      int k = by_index[bid];
      if (!bready) fail("BREADY low");
      if (k < 0) begin
        fail($sformatf("B for id %0d with no write", bid));
      end else begin
        line_data_t value = memory_line(writes[k].line);
        for (int byte_index = 0; byte_index < 2 * BeW; byte_index++) begin
          if (writes[k].w_strb[byte_index]) value[byte_index*8+:8] = writes[k].w_data[byte_index*8+:8];
        end
        memory[writes[k].line] = value;
        writes[k].b_seen = 1'b1;
        writes[k].b_cycle = now;
        by_index[bid] = -1;
        if (bresp[1]) write_err_lines.push_back(writes[k].line);
        last_progress = now;
      end
    end

    // Buffer reads, answered one cycle later
    buf_answer = buf_rd_valid_o && buf_rd_ready_i;
    buf_answer_slot = buf_rd_slot_o;
    buf_answer_beat = buf_rd_beat_o;

    // Error events
    if (err_o.valid) check_error();

    // Counters
    for (int event_index = 0; event_index < NumPerfEvents; event_index++) perf_counts[event_index] += perf_o[event_index];
  endfunction

  function automatic bit take_line(ref line_t lines[$], input line_t line);
    foreach (lines[k]) begin
      if (lines[k] == line) begin
        lines.delete(k);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void check_error();
    if (err_o.code == ERR_AXI_WRITE) begin
      if (!err_o.irq) fail("ERR_AXI_WRITE without the interrupt");
      if (!take_line(write_err_lines, err_o.line)) fail($sformatf("ERR_AXI_WRITE for line 0x%0h", err_o.line));
      for (int extra = 0; extra < int'(err_o.extra); extra++) begin
        if (read_err_lines.size() != 0) void'(read_err_lines.pop_front());
        else if (read_err_optional.size() != 0) void'(read_err_optional.pop_front());
        else fail("an extra error counted with no read error");
      end
    end else if (err_o.code == ERR_AXI_READ) begin
      if (!take_line(read_err_lines, err_o.line) && !take_line(read_err_optional, err_o.line)) begin
        fail($sformatf("ERR_AXI_READ for line 0x%0h", err_o.line));
      end
    end else begin
      fail($sformatf("error code %0d", err_o.code));
    end
  endfunction

  // AXI SLAVE AND DATA BUFFER
  function automatic longint unsigned r_latency();
    return longint'($urandom_range(r_lat_max, r_lat_min));
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  always @(negedge clk_i) begin
    if (rst_ni) begin
      arready <= chance(ar_ready_pct);
      awready <= chance(aw_ready_pct);
      wready <= chance(w_ready_pct) || w_pass != 0;
      buf_rd_ready_i <= chance(buf_ready_pct);
      buf_rd_data_valid_i <= buf_answer;
      if (buf_answer) begin
        buf_rd_data_i <= buffer_data[buf_answer_slot][buf_answer_beat*DataW+:DataW];
        buf_rd_strb_i <= buffer_be[buf_answer_slot][buf_answer_beat*BeW+:BeW];
      end
      if (r_auto) drive_r();
      drive_b();
    end
  end

  function automatic void send_beat(int unsigned slot, bit beat, bit err);
    rvalid <= 1'b1;
    rid <= AxiIdW'(slot);
    rlast <= beat;
    rresp <= err ? 2'b10 : 2'b00;
    rdata <= reads[slot].data[beat*DataW+:DataW];
  endfunction

  function automatic void drive_r();
    rvalid <= 1'b0;
    if (r_slot >= 0) begin
      if (chance(70)) begin
        send_beat(r_slot, 1'b1, $urandom_range(999) < r_err_permille);
        r_slot = -1;
      end
      return;
    end
    foreach (r_due[k]) begin
      if (r_due[k].due <= now && chance(60)) begin
        r_slot = int'(r_due[k].slot);
        send_beat(r_slot, 1'b0, $urandom_range(999) < r_err_permille);
        r_due.delete(k);
        return;
      end
    end
  endfunction

  function automatic void drive_b();
    bvalid <= 1'b0;
    foreach (writes[k]) begin
      if (writes[k].issued && writes[k].w_done && !writes[k].b_seen && k != b_sent) begin
        if (writes[k].b_due == 0) writes[k].b_due = now + longint'($urandom_range(b_lat_max, b_lat_min));
        if ((b_auto || writes[k].b_allowed) && writes[k].b_due <= now && chance(50)) begin
          bvalid <= 1'b1;
          bid <= AxiIdW'(writes[k].index);
          bresp <= ($urandom_range(999) < b_err_permille) ? 2'b10 : 2'b00;
          b_sent = k;
          return;
        end
      end
    end
    b_sent = -1;
  endfunction

  // TRACKER-SIDE DRIVERS
  always @(negedge clk_i) begin
    if (rst_ni) begin
      rd_valid_i <= 1'b0;
      if (read_jobs.size() != 0 && rd_ready_o) begin
        rd_valid_i <= 1'b1;
        rd_i <= read_jobs.pop_front();
      end

      for (int port = 0; port < 2; port++) begin
        if (wr_taken[port]) void'(write_jobs[port].pop_front());
        wr_taken[port] = 1'b0;
        wr_valid_i[port] <= write_jobs[port].size() != 0;
        if (write_jobs[port].size() != 0) wr_i[port] <= write_jobs[port][0];
      end

      // A completion reported in this cycle is not cancelled, so every cancel finds its read pending
      if (cancel_auto) begin
        cancel_valid_i <= 1'b0;
        foreach (cancel_jobs[k]) begin
          automatic slot_t slot = cancel_jobs[k].slot;
          if (!slot_live[slot] || reads[slot].cancelled) begin
            cancel_jobs.delete(k);
            break;
          end
          if (reads[slot].pending && cancel_jobs[k].at <= now && !(rd_done_valid_o && rd_done_slot_o == slot)) begin
            cancel_valid_i <= 1'b1;
            cancel_slot_i <= slot;
            cancel_jobs.delete(k);
            break;
          end
        end
      end
    end
  end

  // TEST STEPS
  task automatic cycles(int unsigned count);
    repeat (count) @(negedge clk_i);
  endtask

  task automatic queue_read(slot_t slot, line_t line, bit spec);
    slot_live[slot] = 1'b1;
    read_live[line] = 1'b1;
    read_jobs.push_back('{slot: slot, line: line, spec: spec});
  endtask

  task automatic queue_write(int port, slot_t slot, line_t line, line_data_t value, line_be_t be, bit strobed);
    buffer_data[slot] = value;
    buffer_be[slot] = be;
    slot_live[slot] = 1'b1;
    if (!write_live.exists(line)) write_live[line] = 0;
    write_live[line]++;
    write_jobs[port].push_back('{slot: slot, line: line, strobed: strobed});
  endtask

  task automatic wait_for(string what, int unsigned limit, ref bit flag);
    int unsigned waited = 0;
    while (!flag) begin
      if (++waited > limit) begin
        fail($sformatf("watchdog: %s did not happen within %0d cycles", what, limit));
        return;
      end
      cycles(1);
    end
  endtask

  function automatic int write_with_slot(slot_t slot);
    for (int k = writes.size() - 1; k >= 0; k--) if (writes[k].slot == slot) return k;
    return -1;
  endfunction

  task automatic wait_write(slot_t slot, string what, bit need_b);
    int unsigned waited = 0;
    int k;
    forever begin
      k = write_with_slot(slot);
      if (k >= 0 && writes[k].issued && writes[k].w_done && (!need_b || writes[k].b_seen)) return;
      if (++waited > 2000) begin
        fail($sformatf("watchdog: %s did not happen within 2000 cycles", what));
        return;
      end
      cycles(1);
    end
  endtask

  task automatic wait_read_done(slot_t slot, string what);
    int unsigned waited = 0;
    while (!reads[slot].done) begin
      if (++waited > 2000) begin
        fail($sformatf("watchdog: %s did not complete within 2000 cycles", what));
        return;
      end
      cycles(1);
    end
  endtask

  task automatic wait_issued(slot_t slot, string what);
    int unsigned waited = 0;
    while (!reads[slot].issued) begin
      if (++waited > 2000) begin
        fail($sformatf("watchdog: %s was not issued within 2000 cycles", what));
        return;
      end
      cycles(1);
    end
  endtask

  // Everything accepted has finished, and the interface reports idle
  task automatic drain(string what);
    int unsigned waited = 0;
    bit busy = 1'b1;
    while (busy) begin
      busy = read_jobs.size() != 0 || write_jobs[0].size() != 0 || write_jobs[1].size() != 0;
      foreach (reads[slot]) busy |= reads[slot].pending;
      foreach (writes[k]) busy |= !writes[k].b_seen;
      if (++waited > 20000) begin
        fail($sformatf("watchdog: %s did not drain within 20000 cycles", what));
        return;
      end
      cycles(1);
    end
    cycles(10);
    if (!idle_o) fail($sformatf("%s: idle_o low with nothing outstanding", what));
  endtask

  // CANCEL IN THE CYCLE OF A READ BEAT
  // A speculative read is issued and held, then its beats are sent by hand with the cancel in the cycle of
  // beat 0, of beat 1 right after beat 0, of beat 1 three cycles after beat 0, and, as a control, with the
  // cancel in the cycle of a beat of another slot. Data of the read from the cancel on must not reach the
  // buffer, the read completes once and dropped, and SPEC_CANCEL counts each cancel.
  task automatic cancel_beat();
    r_auto = 1'b0;
    cancel_auto = 1'b0;
    for (int round = 0; round < 8; round++) begin
      int variant = round % 4;
      slot_t slot = slot_t'(3 + round * 5);
      slot_t other = slot_t'(4 + round * 5);
      line_t line = make_line(round);
      bit cancel_beat0 = (variant == 0);
      int unsigned gap = (variant == 2) ? 3 : 0;

      queue_read(slot, line, 1'b1);
      if (variant == 3) queue_read(other, make_line(100 + round), 1'b0);
      wait_issued(slot, $sformatf("round %0d read", round));
      if (variant == 3) wait_issued(other, $sformatf("round %0d other read", round));
      cycles(2 + round % 3);

      // Beat 0
      if (variant == 3) begin
        send_beat(other, 1'b0, 1'b0);
        cancel_valid_i <= 1'b1;
        cancel_slot_i <= slot;
        cycles(1);
        send_beat(other, 1'b1, 1'b0);
        cancel_valid_i <= 1'b0;
        cycles(1);
        rvalid <= 1'b0;
        cycles(2);
      end
      send_beat(slot, 1'b0, 1'b0);
      if (cancel_beat0) begin
        cancel_valid_i <= 1'b1;
        cancel_slot_i <= slot;
      end
      cycles(1);
      cancel_valid_i <= 1'b0;
      rvalid <= 1'b0;
      if (gap != 0) cycles(gap);

      // Beat 1
      send_beat(slot, 1'b1, 1'b0);
      if (variant == 1 || variant == 2) begin
        cancel_valid_i <= 1'b1;
        cancel_slot_i <= slot;
      end
      cycles(1);
      cancel_valid_i <= 1'b0;
      rvalid <= 1'b0;

      wait_read_done(slot, $sformatf("round %0d read", round));
      if (!reads[slot].dropped) fail($sformatf("round %0d: cancelled read completed as not dropped", round));
      if ((variant == 1 || variant == 2) && !reads[slot].beats_written[0]) begin
        fail($sformatf("round %0d: beat 0, taken before the cancel, did not reach the buffer", round));
      end
      if (reads[slot].beats_written != 2'b00 && variant != 1 && variant != 2) begin
        fail($sformatf("round %0d: beats %b of a read cancelled before its data reached the buffer", round,
                       reads[slot].beats_written));
      end
      if (variant == 3) begin
        wait_read_done(other, $sformatf("round %0d other read", round));
        if (reads[other].dropped || reads[other].beats_written != 2'b11) begin
          fail($sformatf("round %0d: the read of another slot was hit by the cancel", round));
        end
      end
      r_due.delete();
      cycles(5);
    end
    r_auto = 1'b1;
    cancel_auto = 1'b1;
    drain("cancel rounds");
    if (cancel_with_beat != 6) fail($sformatf("%0d cancels met a beat of their slot, expected 6", cancel_with_beat));
    if (perf_counts[PERF_SPEC_CANCEL] != 8) begin
      fail($sformatf("SPEC_CANCEL counted %0d, expected 8", perf_counts[PERF_SPEC_CANCEL]));
    end
    $display("INFO: %0d cancels in the cycle of a beat of their slot", cancel_with_beat);
  endtask

  // PARKED READ PARKED AGAIN
  // A read of a line waits behind the first write of the line, whose B is held. A second write of the line is
  // taken from 3 cycles before to 2 cycles after that B. No read or second write may be issued to the line
  // while a write to it has no B, so every round where the second write came before the read was issued must
  // hold the read until the second B and return the second write's data.
  task automatic repark();
    int unsigned held_twice = 0;
    b_auto = 1'b0;
    for (int round = 0; round < 12; round++) begin
      int offset = round % 6 - 3;
      line_t line = make_line(200 + round);
      slot_t read_slot = slot_t'(5 + round);
      slot_t first_slot = slot_t'(ReadSlots + round);
      slot_t second_slot = slot_t'(TrkEntries + round % BiEntries);
      line_data_t first_value = random_line();
      line_data_t second_value = random_line();
      int first;
      int second;
      bit second_first;

      queue_write(0, first_slot, line, first_value, '1, 1'b0);
      wait_write(first_slot, $sformatf("round %0d first write", round), 1'b0);
      first = write_with_slot(first_slot);
      queue_read(read_slot, line, round % 2 == 0);
      cycles(6);
      if (reads[read_slot].issued) fail($sformatf("round %0d: read issued ahead of the first B", round));

      if (offset < 0) begin
        queue_write(1, second_slot, line, second_value, round >= 6 ? {16{4'b0110}} : '1, round >= 6);
        cycles(-offset);
        writes[first].b_allowed = 1'b1;
      end else begin
        writes[first].b_allowed = 1'b1;
        cycles(offset);
        queue_write(1, second_slot, line, second_value, round >= 6 ? {16{4'b0110}} : '1, round >= 6);
      end
      wait_write(second_slot, $sformatf("round %0d second write", round), 1'b0);
      second = write_with_slot(second_slot);
      cycles(20);
      second_first = reads[read_slot].ar_first == 0 || writes[second].accept_cycle < reads[read_slot].ar_first - 1;
      if (second_first && reads[read_slot].ar_first != 0) begin
        fail($sformatf("round %0d: read issued while the second write waits for its B", round));
      end
      writes[second].b_allowed = 1'b1;
      wait_read_done(read_slot, $sformatf("round %0d read", round));
      if (second_first) begin
        line_data_t want = first_value;
        for (int byte_index = 0; byte_index < 2 * BeW; byte_index++) begin
          if (round < 6 || byte_index % 4 inside {1, 2}) want[byte_index*8+:8] = second_value[byte_index*8+:8];
        end
        if (reads[read_slot].data != want) fail($sformatf("round %0d: read did not return the second write", round));
        if (reads[read_slot].issue_cycle > writes[first].b_cycle) held_twice++;
      end
      cycles(5);
    end
    b_auto = 1'b1;
    drain("re-park rounds");
    $display("INFO: %0d reads held behind a second write after the first B", held_twice);
    if (held_twice < 6) fail($sformatf("only %0d reads were held behind a second write", held_twice));
  endtask

  // READ BEHIND A QUEUED WRITE
  // AWREADY is held low, so a write of another line fills the AW register and the write of the line under test
  // waits in the write queue. A read of that line taken afterwards must wait for the write's B and return its
  // data.
  task automatic read_behind_queued_write();
    for (int round = 0; round < 4; round++) begin
      line_t line = make_line(300 + round);
      slot_t read_slot = slot_t'(7 + round);
      line_data_t value = random_line();
      int write;

      aw_ready_pct = 0;
      cycles(2);
      queue_write(round % 2, round % 2 ? slot_t'(TrkEntries + round) : slot_t'(ReadSlots + round),
                  make_line(400 + round), random_line(), '1, 1'b0);
      queue_write(round % 2, round % 2 ? slot_t'(TrkEntries + 4 + round) : slot_t'(ReadSlots + 4 + round), line,
                  value, '1, 1'b0);
      cycles(4 + round);
      queue_read(read_slot, line, round < 2);
      cycles(10);
      aw_ready_pct = 100;
      wait_read_done(read_slot, $sformatf("round %0d read", round));
      write = write_with_slot(round % 2 ? slot_t'(TrkEntries + 4 + round) : slot_t'(ReadSlots + 4 + round));
      if (write < 0 || !writes[write].b_seen || reads[read_slot].issue_cycle <= writes[write].b_cycle) begin
        fail($sformatf("round %0d: read issued before the B of the write it follows", round));
      end
      if (reads[read_slot].data != value) fail($sformatf("round %0d: read did not return the written line", round));
      cycles(5);
    end
    drain("reads behind queued writes");
  endtask

  // WRITE ORDER OF ONE LINE
  // Two writes of one line with different data wait together, first one in each port queue behind a write
  // of another line held in AW, then both parked behind the held B of a first write of the line. The order
  // of the port handshakes sets the expected order on W (port 0 first for writes taken in one cycle), and
  // the last-taken data must end in memory.
  function automatic slot_t port_slot(int port, int k);
    return port ? slot_t'(TrkEntries + k) : slot_t'(ReadSlots + k);
  endfunction

  task automatic wait_history(int unsigned count, string what);
    int unsigned waited = 0;
    while (order_history.size() < count) begin
      if (++waited > 2000) begin
        fail($sformatf("watchdog: %s: %0d of %0d W bursts of the line within 2000 cycles", what,
                       order_history.size(), count));
        return;
      end
      cycles(1);
    end
  endtask

  task automatic check_order(line_data_t want[$], string what);
    for (int k = 0; k < want.size(); k++) begin
      if (k >= order_history.size()) return;
      if (order_history[k] != want[k]) fail($sformatf("%s: W burst %0d of the line is not the write taken %0d", what, k, k));
    end
  endtask

  task automatic write_order();
    // Both writes in the port queues
    for (int round = 0; round < 6; round++) begin
      int variant = round % 3;
      int filler_port = round % 2;
      int older_port = variant == 0 ? 1 : 0;
      line_t line = make_line(500 + round);
      line_data_t first_value = random_line();
      line_data_t second_value = random_line();
      string what = $sformatf("queue round %0d", round);

      aw_ready_pct = 0;
      cycles(2);
      queue_write(filler_port, port_slot(filler_port, 0), make_line(520 + round), random_line(), '1, 1'b0);
      cycles(4);
      order_line = line;
      order_history.delete();
      queue_write(older_port, port_slot(older_port, 1), line, first_value, '1, 1'b0);
      if (variant != 2) cycles(2);
      queue_write(1 - older_port, port_slot(1 - older_port, 2), line, second_value, '1, 1'b0);
      cycles(6);
      if (order_history.size() != 0) fail($sformatf("%s: a write of the line left with AWREADY low", what));
      aw_ready_pct = 100;
      wait_history(2, what);
      check_order('{first_value, second_value}, what);
      drain(what);
      if (!axi_memory.exists(line) || axi_memory[line] != second_value) fail($sformatf("%s: memory does not hold the last write", what));
      cycles(5);
    end

    // Both writes parked behind one B. A write of another line takes park entry 0 and leaves it before the
    // second write of the line under test parks, so the later write sits in the lower entry.
    b_auto = 1'b0;
    for (int round = 0; round < 4; round++) begin
      int first_port = round % 2;
      int second_port = round / 2;
      line_t line = make_line(600 + round);
      line_t other = make_line(620 + round);
      line_data_t base_value = random_line();
      line_data_t first_value = random_line();
      line_data_t second_value = random_line();
      string what = $sformatf("park round %0d", round);
      int k;

      order_line = line;
      order_history.delete();
      queue_write(0, port_slot(0, 3), other, random_line(), '1, 1'b0);
      queue_write(0, port_slot(0, 4), line, base_value, '1, 1'b0);
      wait_write(port_slot(0, 3), $sformatf("%s first write of the other line", what), 1'b0);
      wait_write(port_slot(0, 4), $sformatf("%s first write", what), 1'b0);
      queue_write(1, port_slot(1, 5), other, random_line(), '1, 1'b0);
      cycles(6);
      queue_write(first_port, port_slot(first_port, 6), line, first_value, '1, 1'b0);
      cycles(6);
      k = write_with_slot(port_slot(0, 3));
      if (k >= 0) writes[k].b_allowed = 1'b1;
      wait_write(port_slot(1, 5), $sformatf("%s second write of the other line", what), 1'b0);
      queue_write(second_port, port_slot(second_port, 7), line, second_value, '1, 1'b0);
      cycles(6);
      if (order_history.size() != 1) fail($sformatf("%s: %0d W bursts of the line before its first B", what,
                                                    order_history.size()));
      k = write_with_slot(port_slot(0, 4));
      if (k >= 0) writes[k].b_allowed = 1'b1;
      wait_history(2, what);
      b_auto = 1'b1;
      wait_history(3, what);
      check_order('{base_value, first_value, second_value}, what);
      drain(what);
      if (!axi_memory.exists(line) || axi_memory[line] != second_value) fail($sformatf("%s: memory does not hold the last write", what));
      b_auto = 1'b0;
      cycles(5);
    end
    b_auto = 1'b1;
  endtask

  // AW AHEAD OF W
  // Both ports offer writes of distinct lines with AWREADY high. With WREADY low from reset, exactly AwAheadMax
  // writes are sent on AW, and the next one comes three cycles or more after the WLAST of the oldest write. With
  // one line stalled between its two beats AW stops at the same count and goes on only after that line's WLAST.
  // While the data buffer refuses the W reads, AW stops after AwAheadNoRead writes.
  typedef struct {
    int unsigned aw;
    int unsigned beats;
    int unsigned wlast;
    int unsigned done;
    line_t lines[$];
    line_data_t values[$];
    slot_t slots[2][$];
  } ahead_round_t;

  task automatic offer_writes(int unsigned per_port, int unsigned first_line, output ahead_round_t round);
    round.aw = aw_slots.size();
    round.beats = w_beat_count;
    round.wlast = wlast_count;
    round.done = done_slots.size();
    round.lines.delete();
    round.values.delete();
    for (int port = 0; port < 2; port++) round.slots[port].delete();
    for (int k = 0; k < int'(per_port); k++) begin
      for (int port = 0; port < 2; port++) begin
        line_t line = make_line(first_line + 2 * k + port);
        line_data_t value = random_line();
        slot_t slot = port_slot(port, k);
        queue_write(port, slot, line, value, '1, 1'b0);
        round.lines.push_back(line);
        round.values.push_back(value);
        round.slots[port].push_back(slot);
      end
    end
  endtask

  function automatic int unsigned aw_since(ahead_round_t round);
    return aw_slots.size() - round.aw;
  endfunction

  function automatic int unsigned beats_since(ahead_round_t round);
    return w_beat_count - round.beats;
  endfunction

  function automatic void expect_held(ahead_round_t round, int unsigned aw_want, int unsigned beats_want, string what);
    if (aw_since(round) != aw_want) begin
      fail($sformatf("%s: %0d AW handshakes, expected %0d", what, aw_since(round), aw_want));
    end
    if (beats_since(round) != beats_want) begin
      fail($sformatf("%s: %0d W beats taken, expected %0d", what, beats_since(round), beats_want));
    end
    if (write_jobs[0].size() == 0 || write_jobs[1].size() == 0) begin
      fail($sformatf("%s: a write port ran out of offered writes", what));
    end
  endfunction

  // Every write of the round completed W in the order of its AW, each port in its own order, and memory
  // holds every line
  task automatic finish_round(ahead_round_t round, string what);
    int unsigned count = round.lines.size();
    int next[2] = '{0, 0};
    drain(what);
    if (aw_since(round) != count || done_slots.size() - round.done != count) begin
      fail($sformatf("%s: %0d AW handshakes and %0d completions for %0d writes", what, aw_since(round),
                     done_slots.size() - round.done, count));
      return;
    end
    for (int k = 0; k < int'(count); k++) begin
      int unsigned slot = aw_slots[round.aw+k];
      int port = slot >= TrkEntries;
      if (done_slots[round.done+k] != slot) begin
        fail($sformatf("%s: write %0d on AW was slot %0d, but slot %0d completed W in its place", what, k, slot,
                       done_slots[round.done+k]));
      end
      if (next[port] >= round.slots[port].size() || slot != round.slots[port][next[port]]) begin
        fail($sformatf("%s: slot %0d left port %0d out of its order", what, slot, port));
      end
      next[port]++;
    end
    foreach (round.lines[k]) begin
      if (!axi_memory.exists(round.lines[k]) || axi_memory[round.lines[k]] != round.values[k]) begin
        fail($sformatf("%s: memory does not hold the write of line 0x%0h", what, round.lines[k]));
      end
    end
  endtask

  task automatic aw_ahead();
    ahead_round_t round;
    string what;
    int unsigned next_aw;
    int unsigned first_wlast;

    // From reset, with WREADY low since reset
    what = "from reset";
    offer_writes(10, 700, round);
    cycles(200);
    expect_held(round, AwAheadMax, 0, what);
    next_aw = round.aw + AwAheadMax;
    first_wlast = wlast_count;
    w_ready_pct = 100;
    for (int waited = 0; aw_cycles.size() <= next_aw; waited++) begin
      if (waited > 2000) begin
        fail($sformatf("watchdog: %s: no AW within 2000 cycles after WREADY rose", what));
        return;
      end
      cycles(1);
    end
    if (wlast_cycles.size() <= first_wlast) begin
      fail($sformatf("%s: AW %0d at edge %0d, before any WLAST", what, AwAheadMax + 1, aw_cycles[next_aw]));
    end else if (aw_cycles[next_aw] < wlast_cycles[first_wlast] + 3) begin
      fail($sformatf("%s: AW %0d at edge %0d, less than three cycles after the first WLAST at edge %0d", what,
                     AwAheadMax + 1, aw_cycles[next_aw], wlast_cycles[first_wlast]));
    end else begin
      $display("INFO: %s: AW %0d came %0d cycles after the first WLAST", what, AwAheadMax + 1,
               aw_cycles[next_aw] - wlast_cycles[first_wlast]);
    end
    finish_round(round, what);

    // The first line stalls between its beats
    what = "stall between beats";
    w_ready_pct = 0;
    cycles(2);
    w_pass = 1;
    offer_writes(10, 740, round);
    cycles(200);
    expect_held(round, AwAheadMax, 1, what);
    if (wlast_count != round.wlast) fail($sformatf("%s: WLAST taken with one beat let through", what));
    next_aw = round.aw + AwAheadMax;
    first_wlast = wlast_count;
    w_pass = 1;
    cycles(200);
    expect_held(round, AwAheadMax + 1, 2, what);
    if (aw_cycles.size() > next_aw && wlast_cycles.size() > first_wlast) begin
      if (aw_cycles[next_aw] <= wlast_cycles[first_wlast]) begin
        fail($sformatf("%s: AW %0d at edge %0d, not after the WLAST of the stalled line at edge %0d", what,
                       AwAheadMax + 1, aw_cycles[next_aw], wlast_cycles[first_wlast]));
      end else begin
        $display("INFO: %s: AW %0d came %0d cycles after the WLAST of the stalled line", what, AwAheadMax + 1,
                 aw_cycles[next_aw] - wlast_cycles[first_wlast]);
      end
    end
    w_ready_pct = 100;
    finish_round(round, what);

    // The data buffer refuses the W reads
    what = "W reads refused";
    buf_ready_pct = 0;
    cycles(2);
    offer_writes(10, 780, round);
    cycles(200);
    expect_held(round, AwAheadNoRead, 0, what);
    buf_ready_pct = 100;
    finish_round(round, what);

    $display("INFO: %0d writes in three rounds", aw_count);
  endtask

  // RANDOM TRAFFIC
  // The tracker's rules: one read per line, and a read or write of a line only when no read of it is pending
  // and every earlier write of it has taken its W beats. B responses may still be owed, so reads and second
  // writes wait in the write table.
  task automatic random_traffic(int unsigned ops);
    int unsigned done_ops = 0;
    ar_ready_pct = 70;
    aw_ready_pct = 70;
    w_ready_pct = 70;
    buf_ready_pct = 80;
    r_lat_min = 4;
    r_lat_max = 60;
    b_lat_min = 4;
    b_lat_max = 90;
    r_err_permille = 15;
    b_err_permille = 30;
    last_progress = now;
    while (done_ops < ops) begin
      cycles(1);
      if (now - last_progress > StallLimit) begin
        fail("watchdog: no completion for 5000 cycles");
        return;
      end
      if (chance(45)) begin
        line_t line = make_line($urandom_range(LinePool - 1));
        bit line_free = !read_live.exists(line) && (!write_live.exists(line) || write_live[line] == 0);
        int kind = $urandom_range(9);
        if (!line_free) continue;
        if (kind < 6) begin
          slot_t slot = slot_t'($urandom_range(ReadSlots - 1));
          if (slot_live[slot] || reads[slot].pending) continue;
          queue_read(slot, line, kind < 4);
          if (kind < 4 && chance(35)) cancel_jobs.push_back('{slot: slot, at: now + $urandom_range(120)});
        end else begin
          int port = kind == 9;
          slot_t slot = port ? slot_t'(TrkEntries + $urandom_range(BiEntries - 1))
                             : slot_t'(ReadSlots + $urandom_range(TrkEntries - ReadSlots - 1));
          line_be_t be = '1;
          bit strobed = chance(30);
          if (slot_live[slot]) continue;
          if (strobed) for (int byte_index = 0; byte_index < 2 * BeW; byte_index++) be[byte_index] = chance(50);
          queue_write(port, slot, line, random_line(), be, strobed);
        end
        done_ops++;
      end
    end
    drain("random traffic");
    if (perf_counts[PERF_SPEC_CANCEL] != cancels_hit) begin
      fail($sformatf("SPEC_CANCEL counted %0d, %0d cancels hit a pending read", perf_counts[PERF_SPEC_CANCEL],
                     cancels_hit));
    end
    $display("INFO: %0d reads, %0d writes, %0d cancels", ar_count, aw_count, cancels_hit);
  endtask

  // MAIN
  initial begin
    void'($value$plusargs("test=%s", test_name));
    label = test_name;
    void'($value$plusargs("label=%s", label));
    if (test_name == "mem_if_aw_ahead") begin
      w_ready_pct = 0;
      wready = 1'b0;
    end
    foreach (by_index[k]) by_index[k] = -1;
    repeat (5) @(negedge clk_i);
    rst_ni = 1'b1;
    cycles(5);

    case (test_name)
      "mem_if_cancel_beat": cancel_beat();
      "mem_if_repark": repark();
      "mem_if_read_behind_queued_write": read_behind_queued_write();
      "mem_if_write_order": write_order();
      "mem_if_aw_ahead": aw_ahead();
      "mem_if_random": random_traffic(3000);
      default: fail($sformatf("no test named %s", test_name));
    endcase

    // Totals of the counters
    if (perf_counts[PERF_AXI_READ] != ar_count) fail($sformatf("AXI_READ counted %0d of %0d", perf_counts[PERF_AXI_READ], ar_count));
    if (perf_counts[PERF_AXI_WRITE] != aw_count) fail($sformatf("AXI_WRITE counted %0d of %0d", perf_counts[PERF_AXI_WRITE], aw_count));
    if (perf_counts[PERF_SPEC_READ] != spec_accepts) begin
      fail($sformatf("SPEC_READ counted %0d of %0d", perf_counts[PERF_SPEC_READ], spec_accepts));
    end
    if (read_err_lines.size() != 0) fail($sformatf("%0d read errors were not logged", read_err_lines.size()));
    if (write_err_lines.size() != 0) fail($sformatf("%0d write errors were not logged", write_err_lines.size()));

    if (errors == 0) $display("TEST PASSED: %s", label);
    else $display("TEST FAILED: %s: %0d errors, first: %s", label, errors, first_error);
    $finish;
  end

  initial begin
    wait (now > CycleLimit);
    fail($sformatf("watchdog: the test ran past %0d cycles", CycleLimit));
    $display("TEST FAILED: %s: %0d errors, first: %s", label, errors, first_error);
    $finish;
  end

endmodule
