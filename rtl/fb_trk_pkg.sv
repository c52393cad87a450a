// Tracker entry record shared by the tracker and its entry controller.
package fb_trk_pkg;

  import fb_pkg::*;

  localparam int unsigned ReplayWaitCycles = 8;  // backoff of a busy or no-BI replay
  localparam int unsigned AtomEntries = 8;  // far-atomic command table

  typedef logic [TrkEntries-1:0] trk_mask_t;

  // Stash phases after the first pass. A dropped stash never leaves STASH_NONE.
  typedef enum logic [2:0] {
    STASH_NONE,
    STASH_HOLD,  // offer owed from a completion pass
    STASH_OFFER,  // offer out, answer awaited
    STASH_DATA,  // accepted, line to the target once the slot holds it
    STASH_ACK,  // line sent, the target's CompAck awaited
    STASH_FINAL  // answer pass owed or in the pipe
  } stash_phase_e;

  typedef struct packed {
    logic valid;
    req_info_t req;
    logic tail;  // youngest entry of its line
    logic pred_wait;  // waits for the entry ahead in its line
    slot_t pred;
    slot_t root;  // head of its line's chain, itself when nothing is ahead
    logic miss_wait;  // the head missed and replays for a way or a back-invalidation entry
    logic early;  // eviction answered behind a waiting miss, freed without a pass
    logic bi_wait;  // waits for the back-invalidation of its line
    logic sweep_flag;  // a sweep found its way busy
    logic sweep_hold;  // waits for the sweep to pass its set
    logic replay_wait;
    logic lookup_hi;  // next lookup goes to the hi port
    logic issued;  // operation in an issue register or in the pipe
    logic first_done;
    logic comp_pass;  // completion pass owed
    logic final_seen;  // result that fixes the response is in
    way_t way;
    logic holds_way;  // first pass hit or allocated its way
    snp_summary_t snp;
    logic snp_wait;
    logic ack_need;
    logic ack_seen;
    data_src_e data_src;
    rsp_op_e rsp_op;
    line_state_e grant;
    logic rsp_err;
    logic write_memory;
    logic strobed;
    logic rsp_pending;
    logic dbid_sent;
    logic dat_pending;
    logic dat_busy;
    logic rd_out;  // memory read asked for and not yet done
    logic rd_cancelled;
    logic cancel_pending;
    logic mem_data;  // usable memory data in the slot
    logic rd_err;
    logic snoop_data;  // a snoop response wrote data into the slot
    logic req_data;  // both requester flits in
    logic req_be_any;
    logic wr_pending;
    logic wr_out;
    logic atom_busy;
    logic atom_held;  // old value saved, the DBID may go
    logic atom_done;
    logic stash_taken;  // the first pass kept the stash
    stash_phase_e stash_phase;
    line_state_e stash_grant;
    logic stash_accept;
    txn_t stash_txn;  // the target's id from its accept
    logic retire_owed;  // the held way turned SA, so a PIPE_BI_RETIRE goes before the release
    logic retiring;  // the PIPE_BI_RETIRE is in an issue register or in the pipe
    // Link
    logic link_send;  // link request owed on LREQ
    logic link_resend;  // credit grant taken, resend with allow_retry clear
    logic link_out;  // link request sent, answer awaited
    logic link_retried;  // refused, waits for a credit grant of its class
    req_op_e link_op;
    logic link_first;  // the lookup asked the link and decided nothing
    logic link_answered;  // answer in, the next lookup is the first pass
    line_state_e link_grant;
    logic link_data_err;  // an earlier link data flit of the answer was flagged
    slot_t remote_slot;  // slot of the remote home from its grant or RSP_COMP_DBID
    logic link_ack_need;  // the link grant is answered with a CompAck
    logic link_ack_owed;  // link CompAck waits for the local CompAck
    logic link_ack_pending;  // link CompAck to send
    logic socket_evict;  // socket eviction owed once the transaction is settled
    logic link_dirty;  // the slot holds a line the link granted M and no local holder took
    logic wb_data;  // RSP_COMP_DBID of a write-back in, the line owed to the remote slot
    logic link_dat_busy;  // the data port sends the line on the link
    logic link_given;  // the write-back line went to a link snoop, its flits carry no byte enable
    logic fwd_owed;  // forwarded request: sent once the local part and the socket eviction are done
    logic fwd_open;  // forwarded request sent, its answers are passed through
    logic fwd_data;  // the requester's data goes on to the remote slot once it is in
    logic fwd_dat_busy;  // the data port sends it
    // Link snoop
    logic lsnp_owed;  // the pass that fixes the answer is in, the answer follows once settled
    line_state_e lsnp_kept;
    logic lsnp_rsp;  // answer without data owed on LRSP out
    logic lsnp_dat;  // DAT_SNP_RESP_DATA owed on LDAT out
    logic lsnp_fwd;  // DAT_COMP_DATA to the remote requester owed
    logic lsnp_fwd_busy;  // the data port sends the forward
    logic lsnp_lend;  // the answer reads the line of a passed write-back in another slot
    rsp_op_e lsnp_rsp_op;
    line_state_e lsnp_fwd_state;
    slot_t lsnp_data_slot;  // slot that holds the dirty line
  } trk_entry_t;

  // Requests of one entry towards the shared ports
  typedef struct packed {
    logic lookup_lo;
    logic pipe_hi;
    logic read;
    logic cancel;
    logic write;
    logic data;
    logic rsp;
    logic atom;
    logic link;
    logic answer;
    logic done;
  } trk_want_t;

  // Lowest set entry. The prefix tree keeps the search at log depth, where a priority loop would
  // be built as a chain through all entries.
  function automatic trk_mask_t first_onehot(trk_mask_t mask);
    trk_mask_t prefix;
    prefix = mask;
    for (int level = 0; level < $clog2(TrkEntries); level++) begin
      prefix = prefix | (prefix << (1 << level));
    end
    return mask & ~(prefix << 1);
  endfunction

  function automatic slot_t onehot_slot(trk_mask_t onehot);
    slot_t index;
    index = '0;
    for (int i = 0; i < TrkEntries; i++) begin
      index |= onehot[i] ? slot_t'(i) : '0;
    end
    return index;
  endfunction

  function automatic slot_t first_slot(trk_mask_t mask);
    return onehot_slot(first_onehot(mask));
  endfunction

endpackage
