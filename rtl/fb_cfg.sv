// APB4 registers, shadow and active configuration, error log and counters.
module fb_cfg
  import fb_pkg::*;
#(
  localparam int unsigned LinkErrSources = 3,  // ingress, link unit, tracker
  localparam int unsigned LinkPerfEvents = PERF_LINK_SNOOP - PERF_LINK_READ + 1,
  localparam int unsigned ReadsW = $clog2(NumSlots + 1)
) (
  input  logic clk_i,
  input  logic rst_ni,

  // APB4 slave
  input  logic psel_i,
  input  logic penable_i,
  input  logic pwrite_i,
  input  logic [ApbAddrW-1:0] paddr_i,
  input  logic [ApbDataW-1:0] pwdata_i,
  input  logic [ApbDataW/8-1:0] pstrb_i,
  input  logic [2:0] pprot_i,
  output logic [ApbDataW-1:0] prdata_o,
  output logic pready_o,
  output logic pslverr_o,

  // Active configuration and derived masks
  output fb_cfg_t cfg_o,
  output way_mask_t way_live_o,
  output way_mask_t way_alloc_o,
  output agent_mask_t agent_snoopable_o,
  output agent_mask_t agent_evict_ok_o,

  // Reconfiguration
  output logic sweep_cmd_valid_o,
  output sweep_cmd_t sweep_cmd_o,
  input  logic sweep_busy_i,
  input  logic sweep_done_i,
  input  agent_mask_t agent_busy_i,
  input  logic init_done_i,
  input  logic reserve_raise_i,  // a raised class reserve waits for free entries

  // Way power
  output way_mask_t way_drained_o,
  input  way_mask_t way_power_good_i,

  // Errors, counters, interrupt
  input  err_event_t [NumErrSources-1:0] err_i,
  input  perf_vec_t [NumErrSources-1:0] perf_i,
  input  err_event_t [LinkErrSources-1:0] link_err_i,  // source 8, after this block in the log order
  input  logic [NumPipes-1:0][WayW:0] ecc_corrected_i,  // corrected SF ways per pipe
  output logic irq_o,

  // Link unit
  input  logic [LinkPerfEvents-1:0] link_perf_i,  // PERF22 to PERF28
  input  logic [ReadsW-1:0] link_reads_open_i,  // link reads added to PERF29 this cycle
  input  logic link_ready_i,  // this slice's link_ready_o
  input  logic link_remote_ready_i  // the remote home's ready, link_ready_i of the slice
);

  typedef logic [ApbDataW-1:0] word_t;
  typedef logic [ApbAddrW-1:0] reg_addr_t;

  // REGISTER OFFSETS
  localparam reg_addr_t RegId = 12'h000;
  localparam reg_addr_t RegBuild = 12'h004;
  localparam reg_addr_t RegCfgWayEnable = 12'h010;
  localparam reg_addr_t RegCfgAgentOnline0 = 12'h014;
  localparam reg_addr_t RegCfgAgentOnline1 = 12'h018;
  localparam reg_addr_t RegCfgControl = 12'h01C;
  localparam reg_addr_t RegCfgReserve = 12'h020;
  localparam reg_addr_t RegCfgStashEnable0 = 12'h024;
  localparam reg_addr_t RegCfgStashEnable1 = 12'h028;
  localparam reg_addr_t RegCommit = 12'h030;
  localparam reg_addr_t RegStatus = 12'h034;
  localparam reg_addr_t RegActWayEnable = 12'h040;
  localparam reg_addr_t RegActAgentOnline0 = 12'h044;
  localparam reg_addr_t RegActAgentOnline1 = 12'h048;
  localparam reg_addr_t RegActControl = 12'h04C;
  localparam reg_addr_t RegActReserve = 12'h050;
  localparam reg_addr_t RegWayState = 12'h054;
  localparam reg_addr_t RegWayDrained = 12'h058;
  localparam reg_addr_t RegInit = 12'h05C;
  localparam reg_addr_t RegActStashEnable0 = 12'h060;
  localparam reg_addr_t RegActStashEnable1 = 12'h064;
  localparam reg_addr_t RegErrStatus = 12'h080;
  localparam reg_addr_t RegErrLine0 = 12'h084;
  localparam reg_addr_t RegErrLine1 = 12'h088;
  localparam reg_addr_t RegErrLocation = 12'h08C;
  localparam reg_addr_t RegEccCorrected = 12'h090;
  localparam reg_addr_t RegIrqStatus = 12'h0A0;
  localparam reg_addr_t RegIrqEnable = 12'h0A4;
  localparam reg_addr_t RegCfgLink = 12'h0C0;
  localparam reg_addr_t RegActLink = 12'h0C4;
  localparam reg_addr_t RegLinkStatus = 12'h0C8;
  localparam reg_addr_t RegPerfBase = 12'h100;
  localparam reg_addr_t RegMapBase = 12'h200;  // CFG_MAP_BASEn at +8n, CFG_MAP_SIZEn at +8n+4

  localparam logic [15:0] BlockId = 16'h4642;
  localparam logic [15:0] BlockVersion = 16'h0004;
  localparam int unsigned OverflowW = 16;
  localparam int unsigned IrqW = 3;
  localparam int unsigned IrqError = 0;
  localparam int unsigned IrqCommitDone = 1;
  localparam int unsigned IrqCommitRejected = 2;
  localparam int unsigned ReserveSumW = TrkCountW + 3;  // class reserves, link snoops, gateway
  localparam int unsigned ErrCountW = $clog2(NumErrSources + 1);
  localparam int unsigned PerfSumW = $clog2(NumErrSources + 2);  // units and the link unit
  localparam int unsigned PerfIndexW = $clog2(NumPerfEvents);  // PERF base is aligned past it
  localparam int unsigned ErrSumW = $clog2((NumErrSources + LinkErrSources) * (2 ** ErrExtraW) + 2);
  localparam int unsigned RejectCauseW = 6;
  localparam int unsigned MapIndexW = $clog2(NumMapRanges);
  localparam int unsigned MapEnableBit = 31;

  function automatic word_t apply_strobe(word_t old_value, word_t new_value,
                                         logic [ApbDataW/8-1:0] strobe);
    word_t result;
    for (int b = 0; b < ApbDataW / 8; b++) begin
      result[b*8+:8] = strobe[b] ? new_value[b*8+:8] : old_value[b*8+:8];
    end
    return result;
  endfunction

  // Control register layout, shared by the shadow and active copies
  function automatic word_t control_word(logic speculation, logic migratory, logic [1:0] threshold,
                                         logic [3:0] share);
    word_t value;
    value       = '0;
    value[0]    = speculation;
    value[1]    = migratory;
    value[5:4]  = threshold;
    value[11:8] = share;
    return value;
  endfunction

  function automatic word_t reserve_word(logic [NumClasses-1:0][TrkCountW-1:0] reserve);
    word_t value;
    value = '0;
    for (int c = 0; c < NumClasses; c++) begin
      value[c*8+:TrkCountW] = reserve[c];
    end
    return value;
  endfunction

  function automatic word_t link_word(link_cfg_t link);
    word_t value;
    value                 = '0;
    value[0]              = link.enable;
    value[8+:AgentW]      = link.link_agent_id;
    value[16+:AgentW]     = link.gateway_id;
    value[24+:GwReserveW] = link.gw_reserve;
    return value;
  endfunction

  function automatic word_t map_word(logic enable, map_addr_t base, map_addr_t size,
                                     logic size_register);
    word_t value;
    value = '0;
    if (size_register) begin
      value[MapAddrW-1:0] = size;
      value[MapEnableBit] = enable;
    end else begin
      value[MapAddrW-1:0] = base;
    end
    return value;
  endfunction


  // ==========================================================================
  // APB DECODE
  // ==========================================================================

  logic access;  // first cycle of the access phase, where the register acts
  logic write;
  word_t wmask;  // byte strobes as a bit mask
  word_t read_data;
  logic mapped;
  logic read_only;
  logic pready_q;
  logic pslverr_q;
  word_t prdata_q;

  assign access = psel_i && penable_i && !pready_q;
  assign write  = access && pwrite_i;

  always_comb begin
    for (int b = 0; b < ApbDataW / 8; b++) begin
      wmask[b*8+:8] = {8{pstrb_i[b]}};
    end
  end

  // Register state
  fb_cfg_t shadow_q;
  fb_cfg_t active_q;
  way_mask_t way_live_q;
  way_mask_t way_alloc_q;
  way_mask_t way_drained_q;
  agent_mask_t snoopable_q;
  agent_mask_t evict_ok_q;

  way_mask_t pend_drain_q;
  way_mask_t pend_init_q;
  agent_mask_t pend_offline_q;
  logic sweep_active_q;
  way_mask_t sweep_drain_q;
  way_mask_t sweep_init_q;
  agent_mask_t sweep_offline_q;
  logic pend_mig_q;
  logic pend_reserve_q;  // a raised class reserve not yet backed

  logic status_done_q;
  logic status_rejected_q;
  logic [RejectCauseW-1:0] reject_cause_q;  // busy, no way, reservations, threshold, tag loss, link
  logic link_locked_q;
  logic status_tag_lost;  // last offline finished while a set was tag-lost
  logic tag_lost;
  agent_mask_t offline_kept;

  logic err_valid_q;
  err_event_t err_log_q;
  logic [OverflowW-1:0] err_overflow_q;
  logic [ApbDataW-1:0] ecc_count_q;
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_enable_q;
  logic [NumPerfEvents-1:0][ApbDataW-1:0] perf_count_q;

  logic busy;
  logic [63:0] shadow_online;  // agent masks widened to two registers
  logic [63:0] active_online;
  logic [63:0] shadow_stash;
  logic [63:0] active_stash;

  word_t shadow_control;
  word_t active_control;
  word_t shadow_reserve;
  word_t active_reserve;
  word_t shadow_link;
  word_t active_link;

  // Map registers, selected by paddr_i[5:2]
  logic map_access;
  logic [MapIndexW-1:0] map_index;
  logic map_size_register;
  word_t map_read;

  assign shadow_online  = 64'(shadow_q.agent_online);
  assign active_online  = 64'(active_q.agent_online);
  assign shadow_stash   = 64'(shadow_q.stash_enable);
  assign active_stash   = 64'(active_q.stash_enable);
  assign shadow_control = control_word(shadow_q.speculation_enable, shadow_q.migratory_enable,
                                       shadow_q.migratory_threshold, shadow_q.sweep_share);
  assign active_control = control_word(active_q.speculation_enable, active_q.migratory_enable,
                                       active_q.migratory_threshold, active_q.sweep_share);
  assign shadow_reserve = reserve_word(shadow_q.class_reserve);
  assign active_reserve = reserve_word(active_q.class_reserve);
  assign shadow_link    = link_word(shadow_q.link);
  assign active_link    = link_word(active_q.link);

  assign map_access        = paddr_i >= RegMapBase &&
                             paddr_i < RegMapBase + reg_addr_t'(8 * NumMapRanges) &&
                             paddr_i[1:0] == 2'b00;
  assign map_index         = paddr_i[3+:MapIndexW];
  assign map_size_register = paddr_i[2];
  assign map_read          = map_word(shadow_q.map[map_index].enable, shadow_q.map[map_index].base,
                                      shadow_q.map[map_index].size, map_size_register);

  logic sweep_left;

  assign sweep_left = (|pend_drain_q) || (|pend_init_q) || (|pend_offline_q) || sweep_active_q;
  assign busy       = sweep_left || pend_reserve_q;

  // Read mux and address check
  always_comb begin
    read_data = '0;
    mapped    = 1'b1;
    read_only = 1'b0;
    unique case (paddr_i)
      RegId: begin
        read_data = {BlockId, BlockVersion};
        read_only = 1'b1;
      end
      RegBuild: begin
        read_data[7:0]   = 8'(NumAgents);
        read_data[15:8]  = 8'(SfWays);
        read_data[23:16] = 8'(TrkEntries);
        read_data[24]    = !IsLarge;
        read_only        = 1'b1;
      end
      RegCfgWayEnable: read_data = ApbDataW'(shadow_q.way_enable);
      RegCfgAgentOnline0: read_data = shadow_online[31:0];
      RegCfgAgentOnline1: read_data = shadow_online[63:32];
      RegCfgControl: read_data = shadow_control;
      RegCfgReserve: read_data = shadow_reserve;
      RegCfgStashEnable0: read_data = shadow_stash[31:0];
      RegCfgStashEnable1: read_data = shadow_stash[63:32];
      RegCommit: read_data = '0;
      RegStatus: begin
        read_data[0]    = !busy;
        read_data[1]    = busy;
        read_data[2]    = status_done_q;
        read_data[3]    = status_rejected_q;
        read_data[4]    = (|pend_drain_q) || (|pend_init_q) || (|sweep_drain_q) || (|sweep_init_q);
        read_data[5]    = (|pend_offline_q) || (|sweep_offline_q);
        read_data[6]    = pend_mig_q;
        read_data[7]    = pend_reserve_q;
        read_data[11:8] = reject_cause_q[3:0];
        read_data[12]   = status_tag_lost;
        read_data[13]   = reject_cause_q[4];
        read_data[14]   = reject_cause_q[5];
        read_only       = 1'b1;
      end
      RegActWayEnable: begin
        read_data = ApbDataW'(active_q.way_enable);
        read_only = 1'b1;
      end
      RegActAgentOnline0: begin
        read_data = active_online[31:0];
        read_only = 1'b1;
      end
      RegActAgentOnline1: begin
        read_data = active_online[63:32];
        read_only = 1'b1;
      end
      RegActControl: begin
        read_data = active_control;
        read_only = 1'b1;
      end
      RegActReserve: begin
        read_data = active_reserve;
        read_only = 1'b1;
      end
      RegWayState: begin
        read_data[15:0]  = 16'(way_live_q);
        read_data[31:16] = 16'(way_alloc_q);
        read_only        = 1'b1;
      end
      RegWayDrained: begin
        read_data = ApbDataW'(way_drained_q);
        read_only = 1'b1;
      end
      RegInit: begin
        read_data[0] = init_done_i;
        read_only    = 1'b1;
      end
      RegActStashEnable0: begin
        read_data = active_stash[31:0];
        read_only = 1'b1;
      end
      RegActStashEnable1: begin
        read_data = active_stash[63:32];
        read_only = 1'b1;
      end
      RegErrStatus: begin
        read_data[0]     = err_valid_q;
        read_data[1]     = err_log_q.fatal;
        read_data[7:4]   = err_log_q.code;
        read_data[15:8]  = 8'(err_log_q.agent);
        read_data[31:16] = err_overflow_q;
      end
      RegErrLine0: begin
        read_data = err_log_q.line[31:0];
        read_only = 1'b1;
      end
      RegErrLine1: begin
        read_data = ApbDataW'(err_log_q.line[LineW-1:32]);
        read_only = 1'b1;
      end
      RegErrLocation: begin
        read_data[SetW-1:0]    = err_log_q.set;
        read_data[16+:WayW]    = err_log_q.way;
        read_only              = 1'b1;
      end
      RegEccCorrected: read_data = ecc_count_q;
      RegIrqStatus: read_data = ApbDataW'(irq_status_q);
      RegIrqEnable: read_data = ApbDataW'(irq_enable_q);
      // The link settings and the map can no longer be written once the link is enabled
      RegCfgLink: begin
        read_data = shadow_link;
        read_only = link_locked_q;
      end
      RegActLink: begin
        read_data = active_link;
        read_only = 1'b1;
      end
      RegLinkStatus: begin
        read_data[0] = link_locked_q;
        read_data[1] = link_ready_i;
        read_data[2] = link_remote_ready_i;
        read_only    = 1'b1;
      end
      default: begin
        mapped = 1'b0;
        if (map_access) begin
          mapped    = 1'b1;
          read_data = map_read;
          read_only = link_locked_q;
        end
        if (paddr_i >= RegPerfBase && paddr_i < RegPerfBase + reg_addr_t'(4 * NumPerfEvents) &&
            paddr_i[1:0] == 2'b00) begin
          // 31 counters do not fill the index, so the select is a mux over the counters alone
          mapped = 1'b1;
          for (int e = 0; e < NumPerfEvents; e++) begin
            if (paddr_i[2+:PerfIndexW] == PerfIndexW'(e)) begin
              read_data = perf_count_q[e];
            end
          end
        end
      end
    endcase
  end

  // One wait state, so that the read select ends in a register and not at a slice output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= access;
      pslverr_q <= access && (!mapped || (pwrite_i && read_only));
      if (access && !pwrite_i) begin
        prdata_q <= read_data;
      end
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

  logic reg_write;  // a write that hits a writable register

  assign reg_write = write && mapped && !read_only;

  function automatic logic write_to(logic enable, reg_addr_t address, reg_addr_t offset);
    return enable && address == offset;
  endfunction

  // ==========================================================================
  // SHADOW CONFIGURATION
  // ==========================================================================

  word_t shadow_way_word;
  word_t shadow_online0_word;
  word_t shadow_online1_word;
  word_t shadow_control_word;
  word_t shadow_reserve_word;
  word_t shadow_stash0_word;
  word_t shadow_stash1_word;
  word_t shadow_link_word;
  word_t shadow_map_word;
  logic map_write;

  assign shadow_way_word     = apply_strobe(ApbDataW'(shadow_q.way_enable), pwdata_i, pstrb_i);
  assign shadow_online0_word = apply_strobe(shadow_online[31:0], pwdata_i, pstrb_i);
  assign shadow_online1_word = apply_strobe(shadow_online[63:32], pwdata_i, pstrb_i);
  assign shadow_control_word = apply_strobe(shadow_control, pwdata_i, pstrb_i);
  assign shadow_reserve_word = apply_strobe(shadow_reserve, pwdata_i, pstrb_i);
  assign shadow_stash0_word  = apply_strobe(shadow_stash[31:0], pwdata_i, pstrb_i);
  assign shadow_stash1_word  = apply_strobe(shadow_stash[63:32], pwdata_i, pstrb_i);
  assign shadow_link_word    = apply_strobe(shadow_link, pwdata_i, pstrb_i);
  assign shadow_map_word     = apply_strobe(map_read, pwdata_i, pstrb_i);
  assign map_write           = reg_write && map_access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= cfg_default();
    end else begin
      if (write_to(reg_write, paddr_i, RegCfgWayEnable)) begin
        shadow_q.way_enable <= shadow_way_word[SfWays-1:0];
      end
      if (write_to(reg_write, paddr_i, RegCfgAgentOnline0)) begin
        shadow_q.agent_online <= agent_mask_t'({shadow_online[63:32], shadow_online0_word});
      end
      if (write_to(reg_write, paddr_i, RegCfgAgentOnline1)) begin
        shadow_q.agent_online <= agent_mask_t'({shadow_online1_word, shadow_online[31:0]});
      end
      if (write_to(reg_write, paddr_i, RegCfgControl)) begin
        shadow_q.speculation_enable  <= shadow_control_word[0];
        shadow_q.migratory_enable    <= shadow_control_word[1];
        shadow_q.migratory_threshold <= shadow_control_word[5:4];
        shadow_q.sweep_share         <= shadow_control_word[11:8];
      end
      if (write_to(reg_write, paddr_i, RegCfgReserve)) begin
        for (int c = 0; c < NumClasses; c++) begin
          shadow_q.class_reserve[c] <= shadow_reserve_word[c*8+:TrkCountW];
        end
      end
      if (write_to(reg_write, paddr_i, RegCfgStashEnable0)) begin
        shadow_q.stash_enable <= agent_mask_t'({shadow_stash[63:32], shadow_stash0_word});
      end
      if (write_to(reg_write, paddr_i, RegCfgStashEnable1)) begin
        shadow_q.stash_enable <= agent_mask_t'({shadow_stash1_word, shadow_stash[31:0]});
      end

      if (write_to(reg_write, paddr_i, RegCfgLink)) begin
        shadow_q.link.enable        <= shadow_link_word[0];
        shadow_q.link.link_agent_id <= shadow_link_word[8+:AgentW];
        shadow_q.link.gateway_id    <= shadow_link_word[16+:AgentW];
        shadow_q.link.gw_reserve    <= shadow_link_word[24+:GwReserveW];
      end

      for (int n = 0; n < NumMapRanges; n++) begin
        if (map_write && map_index == MapIndexW'(n)) begin
          if (map_size_register) begin
            shadow_q.map[n].size   <= shadow_map_word[MapAddrW-1:0];
            shadow_q.map[n].enable <= shadow_map_word[MapEnableBit];
          end else begin
            shadow_q.map[n].base <= shadow_map_word[MapAddrW-1:0];
          end
        end
      end
    end
  end

  // ==========================================================================
  // COMMIT
  // ==========================================================================

  logic commit;
  logic [ReserveSumW-1:0] reserve_sum;
  logic [RejectCauseW-1:0] reject_cause;
  logic commit_accept;
  logic commit_reject;
  logic [NumMapRanges-1:0] map_empty;  // enabled ranges of size 0
  logic link_bad;

  assign commit = write_to(reg_write, paddr_i, RegCommit) && pstrb_i[0] && pwdata_i[0];

  // While the link is enabled, the link-snoop entries and the gateway reserve come out of the
  // tracker with the class reservations
  always_comb begin
    reserve_sum = '0;
    for (int c = 0; c < NumClasses; c++) begin
      reserve_sum = reserve_sum + ReserveSumW'(shadow_q.class_reserve[c]);
    end
    if (shadow_q.link.enable) begin
      reserve_sum = reserve_sum + ReserveSumW'(LinkSnoopEntries) +
                    ReserveSumW'(shadow_q.link.gw_reserve);
    end
    for (int n = 0; n < NumMapRanges; n++) begin
      map_empty[n] = shadow_q.map[n].enable && (shadow_q.map[n].size == '0);
    end
  end

  assign link_bad = shadow_q.link.enable &&
                    ((shadow_q.link.gw_reserve < GwReserveW'(GwReserveMin)) ||
                     (shadow_q.link.gw_reserve > GwReserveW'(GwReserveMax)) || (|map_empty));

  way_mask_t ways_off;
  way_mask_t ways_on;
  agent_mask_t agents_off;
  agent_mask_t agents_on;

  assign ways_off   = active_q.way_enable & ~shadow_q.way_enable;
  assign ways_on    = ~active_q.way_enable & shadow_q.way_enable;
  assign agents_off = active_q.agent_online & ~shadow_q.agent_online;
  assign agents_on  = ~active_q.agent_online & shadow_q.agent_online;

  // Reservation raise
  // Enabling the link closes every class reserve in the ingress, so it counts as a raise of each
  // non-zero reservation.
  logic reserve_up;
  logic reserve_any;
  logic commit_raise;

  always_comb begin
    reserve_up  = 1'b0;
    reserve_any = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      reserve_up  = reserve_up || (shadow_q.class_reserve[c] > active_q.class_reserve[c]);
      reserve_any = reserve_any || (shadow_q.class_reserve[c] != '0);
    end
  end

  assign commit_raise = reserve_up || (shadow_q.link.enable && !active_q.link.enable && reserve_any);

  // The offline sweep cannot find an agent's lines in a tag-lost set, so no agent may leave the
  // snoop set once a set is tag-lost.
  assign reject_cause[0] = busy;
  assign reject_cause[1] = shadow_q.way_enable == '0;
  assign reject_cause[2] = reserve_sum > ReserveSumW'(TrkEntries);
  assign reject_cause[3] = shadow_q.migratory_threshold == 2'd0;
  assign reject_cause[4] = tag_lost && (agents_off != '0);
  assign reject_cause[5] = link_bad;

  assign commit_accept = commit && (reject_cause == '0);
  assign commit_reject = commit && (reject_cause != '0);

  // The map limits are added here, so that the ingress decode compares only
  fb_cfg_t committed;

  always_comb begin
    committed = shadow_q;
    for (int n = 0; n < NumMapRanges; n++) begin
      committed.map[n].limit = map_limit_t'(shadow_q.map[n].base) +
                               map_limit_t'(shadow_q.map[n].size);
    end
  end

  // Sweep launch: drains at once, enabled ways once powered, offline agents once idle
  way_mask_t launch_drain;
  way_mask_t launch_init;
  agent_mask_t launch_offline;
  logic launch;

  assign launch_drain   = pend_drain_q;
  assign launch_init    = pend_init_q & way_power_good_i;
  // The ingress applies an offline commit from the second cycle after it, and a request it
  // admitted until then shows in agent_busy_i two cycles later, so the busy check waits.
  localparam int unsigned OfflineSettle = 3;
  logic [1:0] offline_settle_q;

  assign launch_offline = (offline_settle_q == '0) ? (pend_offline_q & ~agent_busy_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offline_settle_q <= '0;
    end else if (commit_accept && (agents_off != '0)) begin
      offline_settle_q <= 2'(OfflineSettle);
    end else if (offline_settle_q != '0) begin
      offline_settle_q <= offline_settle_q - 1'b1;
    end
  end
  assign launch = !sweep_active_q && !sweep_busy_i && init_done_i &&
                  ((|launch_drain) || (|launch_init) || (|launch_offline));

  // An offline operation also waits for the agent's own transactions, evictions included
  logic sweep_walked_q;
  logic sweep_finish;

  assign sweep_finish = sweep_active_q && (sweep_done_i || sweep_walked_q) &&
                        ((agent_busy_i & sweep_offline_q) == '0);

  // Raise wait
  // reserve_raise_i leaves a register of the ingress, which takes cfg_o one cycle after it
  // changes, so it shows the commit from the third cycle after it on. Until then it may still
  // be low from before the commit, so the check waits.
  localparam int unsigned ReserveSettle = 2;
  logic [1:0] reserve_settle_q;
  logic reserve_finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_settle_q <= '0;
    end else if (commit_accept && commit_raise) begin
      reserve_settle_q <= 2'(ReserveSettle);
    end else if (reserve_settle_q != '0) begin
      reserve_settle_q <= reserve_settle_q - 1'b1;
    end
  end

  assign reserve_finish = pend_reserve_q && (reserve_settle_q == '0) && !reserve_raise_i;

  // Commit end
  // The sweeps and a raise wait apart, and the commit ends with whichever finishes last.
  logic sweep_last;
  logic commit_now;  // accepted and complete in the same cycle
  logic commit_end;

  assign sweep_last = sweep_finish && (pend_drain_q == '0) && (pend_init_q == '0) &&
                      (pend_offline_q == '0);
  assign commit_now = commit_accept && (ways_off == '0) && (ways_on == '0) && (agents_off == '0) &&
                      !commit_raise;
  assign commit_end = (sweep_last || reserve_finish) && (!sweep_left || sweep_last) &&
                      (!pend_reserve_q || reserve_finish);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q          <= cfg_default();
      way_live_q        <= '1;
      way_alloc_q       <= '1;
      way_drained_q     <= '0;
      snoopable_q       <= '1;
      evict_ok_q        <= '1;
      pend_drain_q      <= '0;
      pend_init_q       <= '0;
      pend_offline_q    <= '0;
      sweep_active_q    <= 1'b0;
      sweep_walked_q    <= 1'b0;
      sweep_drain_q     <= '0;
      sweep_init_q      <= '0;
      sweep_offline_q   <= '0;
      sweep_cmd_valid_o <= 1'b0;
      sweep_cmd_o       <= '0;
      pend_mig_q        <= 1'b0;
      pend_reserve_q    <= 1'b0;
      status_done_q     <= 1'b0;
      status_rejected_q <= 1'b0;
      reject_cause_q    <= '0;
      link_locked_q     <= 1'b0;
    end else begin
      sweep_cmd_valid_o <= 1'b0;
      pend_mig_q        <= 1'b0;

      // Sweep finished
      if (sweep_done_i && !sweep_finish) begin
        sweep_walked_q <= 1'b1;
      end
      if (sweep_finish) begin
        sweep_active_q  <= 1'b0;
        sweep_walked_q  <= 1'b0;
        way_live_q      <= (way_live_q & ~sweep_drain_q) | sweep_init_q;
        way_alloc_q     <= way_alloc_q | sweep_init_q;
        way_drained_q   <= way_drained_q | sweep_drain_q;
        snoopable_q     <= snoopable_q & ~(sweep_offline_q & ~offline_kept);
        evict_ok_q      <= evict_ok_q & ~(sweep_offline_q & ~offline_kept);
        sweep_drain_q   <= '0;
        sweep_init_q    <= '0;
        sweep_offline_q <= '0;
      end

      // Raise backed, commit finished
      if (reserve_finish) begin
        pend_reserve_q <= 1'b0;
      end
      if (commit_end) begin
        status_done_q <= 1'b1;
      end

      // Sweep start
      if (launch) begin
        sweep_active_q             <= 1'b1;
        sweep_cmd_valid_o          <= 1'b1;
        sweep_cmd_o.drain_ways     <= launch_drain;
        sweep_cmd_o.init_ways      <= launch_init;
        sweep_cmd_o.offline_agents <= launch_offline;
        sweep_drain_q              <= launch_drain;
        sweep_init_q               <= launch_init;
        sweep_offline_q            <= launch_offline;
        pend_drain_q               <= pend_drain_q & ~launch_drain;
        pend_init_q                <= pend_init_q & ~launch_init;
        pend_offline_q             <= pend_offline_q & ~launch_offline;
      end

      // Commit
      if (commit_reject) begin
        status_rejected_q <= 1'b1;
        reject_cause_q    <= reject_cause;
      end
      if (commit_accept) begin
        active_q          <= committed;
        way_alloc_q       <= way_alloc_q & ~ways_off;
        way_drained_q     <= way_drained_q & ~ways_on;
        snoopable_q       <= snoopable_q | agents_on;
        evict_ok_q        <= evict_ok_q | agents_on;
        pend_drain_q      <= ways_off;
        pend_init_q       <= ways_on;
        pend_offline_q    <= agents_off;
        pend_mig_q        <= (shadow_q.migratory_enable != active_q.migratory_enable) ||
                             (shadow_q.migratory_threshold != active_q.migratory_threshold);
        pend_reserve_q    <= commit_raise;
        status_rejected_q <= 1'b0;
        reject_cause_q    <= '0;
        status_done_q     <= commit_now;
        link_locked_q     <= link_locked_q || shadow_q.link.enable;
      end
    end
  end

  assign cfg_o             = active_q;
  assign way_live_o        = way_live_q;
  assign way_alloc_o       = way_alloc_q;
  assign way_drained_o     = way_drained_q;
  assign agent_snoopable_o = snoopable_q;
  assign agent_evict_ok_o  = evict_ok_q;

  // ==========================================================================
  // ERROR LOG AND INTERRUPTS
  // ==========================================================================

  logic [NumErrSources-1:0] err_valid;
  logic [NumErrSources-1:0] err_first_onehot;
  logic [ErrCountW-1:0] err_count;
  logic [WayW+1:0] ecc_events;
  logic err_irq_event;
  err_event_t err_first;
  logic err_clear;
  logic log_free;
  logic [ErrSumW-1:0] overflow_add;
  logic [OverflowW:0] overflow_sum;
  err_event_t own_err;  // event of this block, after every unit
  err_event_t log_event;
  logic [ErrSumW-1:0] extra_count;
  logic [ErrSumW-1:0] event_count;
  err_event_t link_first;
  logic [ErrSumW-1:0] link_count;  // link events and their further events
  logic link_irq_event;

  always_comb begin
    err_count     = '0;
    err_irq_event = 1'b0;
    err_first     = '0;
    for (int s = 0; s < NumErrSources; s++) begin
      err_valid[s] = err_i[s].valid;
      err_count    = err_count + ErrCountW'(err_i[s].valid);
      if (err_i[s].valid && err_i[s].irq) err_irq_event = 1'b1;
    end
    err_first_onehot = err_valid & ~(err_valid - 1'b1);
    ecc_events = '0;
    for (int p = 0; p < NumPipes; p++) begin
      ecc_events = ecc_events + (WayW + 2)'(ecc_corrected_i[p]);
    end
    for (int s = 0; s < NumErrSources; s++) begin
      if (err_first_onehot[s]) err_first = err_i[s];
    end
  end

  // Every event of the cycle but the logged one goes to the overflow count
  always_comb begin
    extra_count = '0;
    for (int s = 0; s < NumErrSources; s++) begin
      if (err_i[s].valid) extra_count = extra_count + ErrSumW'(err_i[s].extra);
    end
  end

  // Link events, ingress first, then the link unit, then the tracker
  always_comb begin
    link_first     = '0;
    link_count     = '0;
    link_irq_event = 1'b0;
    for (int s = LinkErrSources - 1; s >= 0; s--) begin
      if (link_err_i[s].valid) begin
        link_first = link_err_i[s];
        link_count = link_count + ErrSumW'(link_err_i[s].extra) + 1'b1;
        if (link_err_i[s].irq) link_irq_event = 1'b1;
      end
    end
  end

  assign event_count = ErrSumW'(err_count) + ErrSumW'(own_err.valid) + extra_count + link_count;

  always_comb begin
    if (err_count != '0) begin
      log_event = err_first;
    end else if (own_err.valid) begin
      log_event = own_err;
    end else begin
      log_event = link_first;
    end
  end

  // ECC_CORRECTED counts corrected ways, which the pipes report apart from their error events
  logic [ApbDataW:0] ecc_count_sum;

  assign ecc_count_sum = {1'b0, ecc_count_q} + (ApbDataW + 1)'(ecc_events);

  assign err_clear    = write_to(reg_write, paddr_i, RegErrStatus) && pstrb_i[0] && pwdata_i[0];
  assign log_free     = !err_valid_q || err_clear;
  assign overflow_add = (log_free && event_count != '0) ? event_count - 1'b1 : event_count;
  assign overflow_sum = (err_clear ? '0 : {1'b0, err_overflow_q}) + (OverflowW + 1)'(overflow_add);

  word_t irq_enable_word;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic commit_complete;

  assign commit_complete = commit_now || commit_end;

  assign irq_enable_word = apply_strobe(ApbDataW'(irq_enable_q), pwdata_i, pstrb_i);

  always_comb begin
    irq_set                    = '0;
    irq_set[IrqError]          = err_irq_event || own_err.valid || link_irq_event;
    irq_set[IrqCommitDone]     = commit_complete;
    irq_set[IrqCommitRejected] = commit_reject;
    irq_clear                  = '0;
    if (write_to(reg_write, paddr_i, RegIrqStatus)) begin
      irq_clear = pwdata_i[IrqW-1:0] & wmask[IrqW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q    <= 1'b0;
      err_log_q      <= '0;
      err_overflow_q <= '0;
      ecc_count_q    <= '0;
      irq_status_q   <= '0;
      irq_enable_q   <= '0;
    end else begin
      if (err_clear) begin
        err_valid_q <= 1'b0;
        err_log_q   <= '0;
      end
      if (log_free && event_count != '0) begin
        err_valid_q <= 1'b1;
        err_log_q   <= log_event;
      end
      err_overflow_q <= overflow_sum[OverflowW] ? '1 : overflow_sum[OverflowW-1:0];

      if (write_to(reg_write, paddr_i, RegEccCorrected)) begin
        ecc_count_q <= ApbDataW'(ecc_events);
      end else begin
        ecc_count_q <= ecc_count_sum[ApbDataW] ? '1 : ecc_count_sum[ApbDataW-1:0];
      end

      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (write_to(reg_write, paddr_i, RegIrqEnable)) begin
        irq_enable_q <= irq_enable_word[IrqW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_o <= 1'b0;
    end else begin
      irq_o <= |(((irq_status_q & ~irq_clear) | irq_set) & irq_enable_q);
    end
  end

  // ==========================================================================
  // OFFLINE AFTER A TAG LOSS
  // ==========================================================================

  fb_cfg_offline u_offline (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .err_i            (err_i),
    .offline_done_i   (sweep_finish),
    .offline_agents_i (sweep_offline_q),
    .commit_accept_i  (commit_accept),
    .tag_lost_o       (tag_lost),
    .offline_kept_o   (offline_kept),
    .status_tag_lost_o(status_tag_lost),
    .err_o            (own_err)
  );

  // ==========================================================================
  // PERFORMANCE COUNTERS
  // ==========================================================================

  logic [NumPerfEvents-1:0][PerfSumW-1:0] perf_add;
  logic [NumPerfEvents-1:0][ApbDataW-1:0] perf_step;

  // ECC_CORRECTED counts ways, as its register does, and not the pipes' event bits. LINK_READ_CYCLES
  // adds the link reads open in the cycle.
  always_comb begin
    for (int e = 0; e < NumPerfEvents; e++) begin
      perf_add[e] = '0;
      for (int s = 0; s < NumErrSources; s++) begin
        perf_add[e] = perf_add[e] + PerfSumW'(perf_i[s][e]);
      end
    end
    for (int e = 0; e < LinkPerfEvents; e++) begin
      perf_add[PERF_LINK_READ+e] = perf_add[PERF_LINK_READ+e] + PerfSumW'(link_perf_i[e]);
    end
    for (int e = 0; e < NumPerfEvents; e++) begin
      perf_step[e] = ApbDataW'(perf_add[e]);
    end
    perf_step[PERF_ECC_CORRECTED] = ApbDataW'(ecc_events);
    perf_step[PERF_LINK_READ_CYCLES] = ApbDataW'(perf_add[PERF_LINK_READ_CYCLES]) +
                                       ApbDataW'(link_reads_open_i);
  end

  // A counter offset is always mapped and writable, so its clear decodes the address alone and
  // keeps the lock and read-only checks of the other registers off the counter paths
  logic [NumPerfEvents-1:0] perf_clear;

  always_comb begin
    for (int e = 0; e < NumPerfEvents; e++) begin
      perf_clear[e] = write_to(write, paddr_i, RegPerfBase + reg_addr_t'(4 * e));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_count_q <= '0;
    end else begin
      for (int e = 0; e < NumPerfEvents; e++) begin
        if (perf_clear[e]) begin
          perf_count_q[e] <= perf_step[e];
        end else begin
          perf_count_q[e] <= perf_count_q[e] + perf_step[e];
        end
      end
    end
  end

  logic unused_inputs;

  assign unused_inputs = ^{pprot_i, wmask, shadow_way_word, shadow_control_word, irq_enable_word,
                           err_log_q.valid, err_log_q.irq, err_log_q.extra, shadow_link_word,
                           shadow_map_word};

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && !pready_o |=> pready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> $past(psel_i && penable_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |=> !pready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i |-> !$isunknown(paddr_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i |-> !$isunknown(penable_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i |-> !$isunknown(pwrite_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (way_alloc_o & ~way_live_o) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (way_drained_o & way_live_o) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cfg_o.agent_online & ~agent_snoopable_o) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) agent_snoopable_o == agent_evict_ok_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !busy && !tag_lost |-> agent_snoopable_o == cfg_o.agent_online);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_accept && tag_lost |-> agents_off == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_done_i |-> sweep_active_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_cmd_valid_o |=> sweep_active_q || sweep_done_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_accept |-> !busy);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (offline_settle_q != '0) |-> (launch_offline == '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_o.way_enable != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_o.migratory_threshold != 2'd0);

  // Link and map
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_o.link.enable == link_locked_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_locked_q |-> shadow_q.link.enable);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   link_locked_q |=> $stable(shadow_q.link) && $stable(shadow_q.map));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cfg_o.link.enable |-> 32'(cfg_o.link.gw_reserve) >= GwReserveMin &&
                                         32'(cfg_o.link.gw_reserve) <= GwReserveMax);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_accept |=> $stable(cfg_o.map));
  for (genvar n = 0; n < NumMapRanges; n++) begin : g_map_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     cfg_o.map[n].limit == map_limit_t'(cfg_o.map[n].base) + map_limit_t'(cfg_o.map[n].size));
    assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_q.map[n].limit == '0);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) (|perf_clear) |-> reg_write);

  // Stash enable mask and counters
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_accept |=> cfg_o.stash_enable == $past(shadow_q.stash_enable));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_accept |=> $stable(cfg_o.stash_enable));

  for (genvar e = PERF_STASH_OFFER; e <= PERF_STASH_DROP; e++) begin : g_stash_counter_check
    logic [NumErrSources-1:0] sources;  // units reporting the event

    for (genvar s = 0; s < NumErrSources; s++) begin : g_source
      assign sources[s] = perf_i[s][e];
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !perf_clear[e] |=>
                     perf_count_q[e] == $past(perf_count_q[e] + ApbDataW'($countones(sources))));
  end

  // Commit status, one completion per accepted commit
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_reserve_q |-> busy);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(status_done_q && busy));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pend_reserve_q |-> !reserve_raise_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_accept && !commit_raise |=> !pend_reserve_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_complete |-> commit_accept || busy);
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_complete |=> !busy && status_done_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_accept && !commit_complete |=> busy && !status_done_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy && !commit_complete |=> busy);

endmodule
