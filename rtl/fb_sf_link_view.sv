// Socket view of a remote line at P3: socket state, link-first case and link-snoop row, registered.
module fb_sf_link_view
  import fb_pkg::*;
(
  input logic clk_i,

  // Operation in P3
  input pipe_op_t op_i,
  input logic hit_i,
  input dir_entry_t hit_entry_i,
  input logic tag_lost_i,

  // Requester in the hit entry, from the stash view
  input logic owner_is_requester_i,
  input logic requester_named_i,
  input logic requester_covered_i,
  input logic rest_empty_i,
  input logic sharers_empty_i,
  input logic migrate_i,

  // Request of a remote line, for P4
  output logic remote_o,  // request of a remote line, not a link snoop
  output logic link_first_o,  // send link_op, decide nothing, when a StoreExcl finds its monitor
  output logic exclusive_o,  // StoreExcl, whose monitor answer P4 applies
  output req_op_e link_op_o,
  output logic socket_unique_o,  // the socket holds the line unique after this pass, so SC is SCU
  output logic evict_o,  // the pass leaves no local holder of a line that the socket holds
  output logic clear_o,  // the pass ends the socket's copy: clear every monitor on the line
  output logic cap_shared_o,  // a ReadShared miss takes S, because the socket holds S
  output logic grant_dirty_o,  // the link granted M, which the requester takes over
  output logic forward_o,  // the request goes on to the remote home after its local part
  output logic fail_keep_o,  // StoreExcl that fails after a unique grant: SC entry becomes SCU
  output logic fail_clear_o,  // the same with no local holder: socket eviction and monitor clear

  // Link snoop, for P4
  output logic lsnp_o,  // link-snoop rows replace the request rows
  output logic lsnp_lookup_o,
  output logic lsnp_snoop_o,  // the first pass sends a local snoop
  output snp_op_e lsnp_snoop_op_o,
  output logic lsnp_broadcast_o,
  output logic lsnp_include_owner_o,
  output logic lsnp_include_sharers_o,
  output logic lsnp_answer_o,  // the first pass answers
  output line_state_e lsnp_kept_o,  // kept state of a first-pass answer
  output logic lsnp_to_sc_o,  // first pass writes SC over SCU
  output logic lsnp_unique_o,  // invalidating snoop
  output logic lsnp_clean_o,  // SNP_CLEAN_SHARED on a unique socket
  output logic lsnp_held_o  // hit entry not SA, so the completion pass may write it
);

  typedef enum logic [1:0] {
    SOCKET_I,
    SOCKET_S,
    SOCKET_UNIQUE,
    SOCKET_UNKNOWN
  } socket_e;

  req_op_e opcode;
  dir_state_e state;
  logic lookup;
  logic complete;
  logic tracker_op;
  logic remote;
  logic has_owner;
  logic owner_other;
  logic others;
  logic only_owner;
  socket_e entry_socket;
  socket_e socket;
  logic answered;
  logic granted;

  assign opcode = op_i.req.opcode;
  assign lookup = (op_i.kind == PIPE_LOOKUP);
  assign complete = (op_i.kind == PIPE_COMPLETE);
  assign tracker_op = lookup || complete || (op_i.kind == PIPE_BI_RETIRE);
  assign remote = op_i.req.remote && !op_i.req.link_snoop && tracker_op;
  assign state = hit_i ? hit_entry_i.tag.state : DIR_I;
  assign has_owner = (state == DIR_SD) || (state == DIR_UX);
  assign owner_other = has_owner && !owner_is_requester_i;
  assign others = hit_i && !rest_empty_i;
  assign only_owner = owner_other && !others && !requester_covered_i;

  // SOCKET STATE
  always_comb begin
    unique case (state)
      DIR_I: entry_socket = SOCKET_I;
      DIR_SC: entry_socket = SOCKET_S;
      DIR_SA: entry_socket = SOCKET_UNKNOWN;
      default: entry_socket = SOCKET_UNIQUE;
    endcase
  end

  // A ReadOnce answer leaves the socket as it is
  assign answered = lookup && op_i.link_answered;
  assign granted = answered && (op_i.link_grant != ST_I);

  always_comb begin
    socket = entry_socket;
    if (granted) begin
      socket = (op_i.link_grant == ST_S) ? SOCKET_S : SOCKET_UNIQUE;
    end
  end

  // LINK FIRST
  // The row's permission and data needs, from the same flags that the P4 rows use. The monitor
  // answer of a StoreExcl is applied at P4, because it comes from the P4 updates of both pipes.
  logic read_op;
  logic unique_op;
  logic upgrade_named;
  logic exclusive;
  logic stash;
  logic need_permission;
  logic home_data;
  req_op_e permission_op;

  assign read_op = (opcode == REQ_READ_SHARED) || (opcode == REQ_READ_EXCL);
  assign unique_op = (opcode == REQ_READ_UNIQUE) || (opcode == REQ_UPGRADE) ||
                     (opcode == REQ_STORE_EXCL);
  assign exclusive = (opcode == REQ_STORE_EXCL);
  assign upgrade_named = (opcode != REQ_READ_UNIQUE) && hit_i &&
                         (owner_is_requester_i || requester_named_i);
  assign stash = op_i.req.stash;

  always_comb begin
    need_permission = 1'b0;
    home_data = 1'b0;
    permission_op = REQ_READ_SHARED;
    if (read_op && !stash) begin
      need_permission = (socket == SOCKET_I);
      if (!hit_i || (state == DIR_SC) || (state == DIR_SCU) || owner_is_requester_i) begin
        home_data = 1'b1;
      end else if ((opcode == REQ_READ_SHARED) && migrate_i) begin
        home_data = !only_owner;
      end else begin
        home_data = requester_covered_i;
      end
    end else if (unique_op) begin
      if (upgrade_named) begin
        need_permission = (socket == SOCKET_S);
        permission_op = REQ_UPGRADE;
      end else begin
        need_permission = (socket != SOCKET_UNIQUE);
        permission_op = REQ_READ_UNIQUE;
        home_data = !has_owner || !only_owner;
      end
    end else if (opcode == REQ_READ_ONCE) begin
      home_data = 1'b1;
    end
  end

  // An SA entry first goes to its broadcast, which also ends the socket's copy
  logic link_first;
  req_op_e link_op;

  assign link_first = remote && lookup && (entry_socket != SOCKET_UNKNOWN) &&
                      (need_permission || (home_data && !answered));
  assign link_op = need_permission ? permission_op : REQ_READ_ONCE;

  // PASS THAT ENDS THE SOCKET'S COPY
  // The entry is written I by the last holder's eviction, by a request that takes the line out of
  // the socket, or by a completion pass whose owner kept nothing
  logic held;
  logic owner_leaves;
  logic sharer_leaves;
  logic empties;
  logic lost_body;

  assign held = hit_i && (entry_socket != SOCKET_UNKNOWN);
  assign owner_leaves = owner_is_requester_i &&
                        ((state == DIR_UX) || ((state == DIR_SD) && sharers_empty_i));
  assign sharer_leaves = !owner_is_requester_i && requester_named_i &&
                         ((state == DIR_SC) || (state == DIR_SCU)) && rest_empty_i;
  assign lost_body = hit_i && (state == DIR_SA) && (lookup || (op_i.kind == PIPE_BI_RETIRE));

  always_comb begin
    empties = 1'b0;
    if (lookup) begin
      unique case (opcode)
        REQ_EVICT_CLEAN, REQ_EVICT_DIRTY: empties = owner_leaves || sharer_leaves;
        REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_ATOMIC, REQ_CLEAN_INVALID: empties = 1'b1;
        default: empties = 1'b0;
      endcase
    end else if (complete && ((read_op && (state == DIR_SD) && !owner_is_requester_i) ||
                              (((opcode == REQ_READ_ONCE) || (opcode == REQ_CLEAN_SHARED)) &&
                               has_owner))) begin
      empties = (op_i.snp.owner_kept == ST_I) && sharers_empty_i;
    end
  end

  // REQUEST OF A REMOTE LINE
  logic forward;

  assign forward = (opcode == REQ_WRITE_UNIQUE_FULL) || (opcode == REQ_WRITE_UNIQUE_PTL) ||
                   (opcode == REQ_ATOMIC) || (opcode == REQ_CLEAN_INVALID) ||
                   (opcode == REQ_CLEAN_SHARED);

  always_ff @(posedge clk_i) begin
    remote_o        <= remote;
    link_first_o    <= link_first;
    link_op_o       <= link_op;
    socket_unique_o <= remote && (socket == SOCKET_UNIQUE);
    evict_o         <= remote && held && empties;
    cap_shared_o    <= remote && (opcode == REQ_READ_SHARED) && (socket == SOCKET_S);
    grant_dirty_o   <= remote && granted && (op_i.link_grant == ST_M);
    forward_o       <= remote && lookup && forward && (entry_socket != SOCKET_UNKNOWN);
    exclusive_o     <= exclusive;
    fail_keep_o     <= remote && granted && exclusive && (socket == SOCKET_UNIQUE) &&
                       (state == DIR_SC);
    fail_clear_o    <= remote && granted && exclusive && !hit_i;
  end

  // LINK SNOOP ROWS
  typedef enum logic [1:0] {
    LSNP_SHARED,
    LSNP_CLEAN,
    LSNP_UNIQUE,
    LSNP_STASH
  } lsnp_class_e;

  lsnp_class_e snoop_class;
  logic lsnp;
  logic snooped;
  logic broadcast;
  logic answer;
  line_state_e kept;
  snp_op_e local_op;
  logic lsnp_clear;

  always_comb begin
    unique case (op_i.req.lsnp_op)
      SNP_SHARED, SNP_SHARED_FWD: snoop_class = LSNP_SHARED;
      SNP_CLEAN_SHARED: snoop_class = LSNP_CLEAN;
      SNP_STASH_SHARED, SNP_STASH_UNIQUE: snoop_class = LSNP_STASH;
      default: snoop_class = LSNP_UNIQUE;
    endcase
  end

  // An SA hit waits for its broadcast as a request does
  assign lsnp = op_i.req.link_snoop && tracker_op && !(lookup && (state == DIR_SA));

  always_comb begin
    snooped = 1'b0;
    broadcast = 1'b0;
    local_op = (op_i.req.lsnp_op == SNP_CLEAN_INVALID) ? SNP_CLEAN_INVALID : SNP_UNIQUE;
    answer = 1'b1;
    kept = ST_I;
    if (!hit_i) begin
      // A miss in a tag-lost set collects the line from every agent first
      broadcast = tag_lost_i && (snoop_class != LSNP_STASH);
      snooped = broadcast;
      local_op = SNP_CLEAN_INVALID;
    end else begin
      unique case (snoop_class)
        LSNP_SHARED: begin
          snooped = has_owner;
          local_op = SNP_SHARED;
          kept = ST_S;
        end
        LSNP_CLEAN: begin
          snooped = has_owner;
          local_op = SNP_CLEAN_SHARED;
          kept = (state == DIR_SC) ? ST_S : ST_E;
        end
        LSNP_UNIQUE: begin
          snooped = 1'b1;
        end
        default: begin
          kept = (state == DIR_SC) ? ST_S : ST_E;
        end
      endcase
    end
    answer = !snooped;
  end

  // The socket goes to I at an answer that keeps I
  always_comb begin
    if (lookup) begin
      lsnp_clear = lsnp && answer && (kept == ST_I);
    end else begin
      lsnp_clear = lsnp &&
                   ((snoop_class == LSNP_UNIQUE) || !hit_i ||
                    ((state != DIR_SA) && (op_i.snp.owner_kept == ST_I) && sharers_empty_i));
    end
  end

  always_ff @(posedge clk_i) begin
    lsnp_o                 <= lsnp;
    lsnp_lookup_o          <= lookup;
    lsnp_snoop_o           <= lookup && snooped;
    lsnp_snoop_op_o        <= local_op;
    lsnp_broadcast_o       <= broadcast;
    lsnp_include_owner_o   <= has_owner;
    lsnp_include_sharers_o <= (snoop_class == LSNP_UNIQUE);
    lsnp_answer_o          <= lookup && answer;
    lsnp_kept_o            <= kept;
    lsnp_to_sc_o           <= lookup && (snoop_class == LSNP_SHARED) && (state == DIR_SCU);
    lsnp_unique_o          <= (snoop_class == LSNP_UNIQUE) || !hit_i;
    lsnp_clean_o           <= (snoop_class == LSNP_CLEAN);
    lsnp_held_o            <= hit_i && (state != DIR_SA);
    clear_o                <= (remote && ((held && empties) || lost_body)) || lsnp_clear;
  end

  logic unused_op;

  assign unused_op = ^{op_i.slot, op_i.way, op_i.sweep, op_i.sweep_done_ways, op_i.stash_read_err,
                       op_i.snp.data_to_home, op_i.snp.dirty, op_i.snp.forwarded, op_i.snp.count,
                       op_i.snp.stash_answered, op_i.snp.stash_accept, op_i.req.src,
                       op_i.req.txn_id, op_i.req.line, op_i.req.offset, op_i.req.qos,
                       op_i.req.atomic_op, op_i.req.atomic_dword, op_i.req.stash_tgt,
                       op_i.req.stash_enabled,
                       hit_entry_i.tag.tag, hit_entry_i.body};

endmodule
