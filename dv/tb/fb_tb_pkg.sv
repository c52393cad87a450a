package fb_tb_pkg;
  import fb_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function void fbm_init(input int agents, input int agents_in_build, input int verbose);
  import "DPI-C" function void fbm_reset();
  import "DPI-C" function void fbm_set_online(input int agent, input int online);
  import "DPI-C" function void fbm_offline_done(input int agent);
  import "DPI-C" function void fbm_set_stash_enable(input longint mask);
  import "DPI-C" function void fbm_map_range(input int range, input longint base, input longint size, input int enable);
  import "DPI-C" function void fbm_map_commit();
  import "DPI-C" function void fbm_map_settle();
  import "DPI-C" function int fbm_map_remote(input longint line);
  import "DPI-C" function int fbm_map_refusals();
  import "DPI-C" function int fbm_map_resend_refusals();
  import "DPI-C" function void fbm_link_enable(input int enable);
  import "DPI-C" function void fbm_link_gateway(input int agent);
  import "DPI-C" function int fbm_link_remote(input longint line);
  import "DPI-C" function void fbm_remote_mem_read(input longint line, input int beat, output bit [DataW-1:0] data);
  import "DPI-C" function void fbm_remote_mem_write(input longint line, input int beat, input bit [DataW-1:0] data,
                                                    input int unsigned strb);
  import "DPI-C" function int fbm_remote_check(input longint line, input bit [2*DataW-1:0] data, input string what,
                                               input int older);
  import "DPI-C" function int fbm_remote_agent(input longint line, input int state);
  import "DPI-C" function int fbm_remote_store(input longint line, input int word, input longint value);
  import "DPI-C" function void fbm_remote_read_once(input longint line);
  import "DPI-C" function void fbm_link_err_allow(input longint line);
  import "DPI-C" function void fbm_mem_read(input longint line, input int beat, output bit [DataW-1:0] data);
  import "DPI-C" function void fbm_mem_write(input longint line, input int beat, input bit [DataW-1:0] data,
                                             input int unsigned strb);
  import "DPI-C" function int fbm_req(input int agent, input int op, input longint line, input int txn, input int qos,
                                      input int allow_retry, input int atomic_op, input int atomic_dword, input int offset,
                                      input int stash, input int stash_tgt);
  import "DPI-C" function int fbm_write_data(input int agent, input int txn, input bit [2*DataW-1:0] data,
                                             input bit [2*BeW-1:0] be);
  import "DPI-C" function int fbm_write_clean_data(input int agent, input int txn, input bit [2*DataW-1:0] data,
                                                   input bit [2*BeW-1:0] be);
  import "DPI-C" function int fbm_atomic_data(input int agent, input int txn, input longint operand, input longint swap);
  import "DPI-C" function int fbm_atomic_result(input int agent, input int txn, input bit [2*DataW-1:0] data,
                                                input bit [2*BeW-1:0] be, input int err);
  import "DPI-C" function int fbm_rsp(input int agent, input int opcode, input int txn, input int state, input int err,
                                      input int qos, input int slot);
  import "DPI-C" function int fbm_grant(input int agent, input int txn, input int state, input bit [2*DataW-1:0] data,
                                        input int err, input int forwarded);
  import "DPI-C" function int fbm_snoop(input int agent, input int opcode, input longint line, input int fwd_agent,
                                        input int fwd_txn, input int slot);
  import "DPI-C" function int fbm_data_out(input int agent, input longint line, input int kind,
                                           input bit [2*DataW-1:0] data, input int be_all);
  import "DPI-C" function int fbm_state(input int agent, input longint line, input int state);
  import "DPI-C" function int fbm_store(input int agent, input longint line, input int word, input longint value);
  import "DPI-C" function int fbm_evict(input int agent, input longint line, input int dirty);
  import "DPI-C" function int fbm_stash_answer(input int agent, input int slot, input longint line, input int accept,
                                               input int txn);
  import "DPI-C" function int fbm_stash_grant(input int agent, input int txn, input int state,
                                              input bit [2*DataW-1:0] data, input int err);
  import "DPI-C" function int fbm_stash_settle();
  import "DPI-C" function void fbm_stash_counts(output int offers, output int accepts, output int declines,
                                                output int drops, output int grants);
  import "DPI-C" function int fbm_holders(input longint line);
  import "DPI-C" function int fbm_final();
  import "DPI-C" function int fbm_errors();
  import "DPI-C" function string fbm_first_error();

  localparam int DataSnoop = 0;
  localparam int DataEvict = 1;
  localparam int DataForward = 2;

  typedef bit [2*DataW-1:0] line_data_t;
  typedef bit [2*BeW-1:0] line_be_t;

  // TEST STATUS
  string test_name = "unknown";
  longint unsigned now = 0;
  bit failed = 1'b0;

  function automatic void tb_fail(string why);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED: %s: %s (cycle %0d)", test_name, why, now);
      $fatal(1, "test failed");
    end
  endfunction

  // Port rule violations are counted and the run goes on, so one log shows every rule broken
  int unsigned soft_errors = 0;
  bit overrun_test = 1'b0;  // lets a test send flits without credits
  string first_soft_error = "";

  function automatic void tb_error(string why);
    if (soft_errors == 0) first_soft_error = $sformatf("%s (cycle %0d)", why, now);
    soft_errors++;
    $display("ERROR: %s (cycle %0d)", why, now);
    if (soft_errors >= 50) tb_fail({"too many errors, first: ", first_soft_error});
  endfunction

  function automatic void model_check(int result);
    if (result != 0) tb_fail({"reference model: ", fbm_first_error()});
  endfunction

  // SF MACRO ACCESS
  // A test fills these and triggers sf_poke, and the matching macro model instance answers in the same time step.
  event sf_poke;
  bit sf_write = 1'b0;
  int sf_pipe_sel = 0;
  int sf_bank_sel = 0;
  int sf_way_sel = 0;
  int sf_row_sel = 0;
  logic [SfRowW-1:0] sf_wdata;
  logic [SfRowW-1:0] sf_rdata;
  int sf_hits = 0;

  // Triggering sf_dump copies every macro into sf_image at once. A scan of many rows should use it, because each
  // sf_poke costs a scheduler iteration of its own and a simulator may cap the iterations of one time step.
  event sf_dump;
  logic [SfRowW-1:0] sf_image[NumPipes][BanksPerPipe][SfWays][SetsPerBank];
  int sf_copies = 0;

  // Stimulus uses its own generator so that a seed gives the same run in every simulator.
  class fb_rand;
    static bit [63:0] state = 64'h2545_f491_4f6c_dd1d;

    static function void seed(int unsigned value);
      state = 64'h9e37_79b9_7f4a_7c15 ^ {32'h0, value} ^ ({32'h0, value} << 29);
      if (state == 0) state = 64'h1;
      void'(next());
      void'(next());
    endfunction

    static function bit [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    // Uniform value in 0 .. limit-1
    static function int unsigned below(int unsigned limit);
      if (limit <= 1) return 0;
      return int'(next() % 64'(limit));
    endfunction

    static function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    static function bit percent(int unsigned pct);
      return below(100) < pct;
    endfunction
  endclass

  // KNOBS
  class fb_knobs;
    int unsigned seed = 1;
    int unsigned agents = NumAgents;
    int unsigned mem_lat_min = 100;
    int unsigned mem_lat_max = 100;
    int unsigned axi_ready_pct = 100;
    int unsigned axi_rd_err_pct = 0;
    int unsigned axi_wr_err_pct = 0;
    int unsigned in_bp_pct = 0;  // cycles a ready input flit is held back
    int unsigned out_bp_pct = 0;  // credit returns given a long delay
    int unsigned out_credit_delay = 2;
    int unsigned out_credits = OutCreditMax;
    int unsigned fwd_delay = 3;
    int unsigned idle_limit = 20000;
    longint unsigned max_cycles = 400000;
    int unsigned ops = 2000;
    int unsigned lines = 24;
    int unsigned verbose = 0;
    bit mixed_atomics = 1'b1;  // mixed traffic includes far atomics
    int unsigned stash_pct = 0;  // share of random requests that are write stashes or StashOnce
    int unsigned stash_accept_pct = 50;  // offers an agent accepts when no rule makes it decline
    int unsigned wclean_pct = 3;  // random steps that send WriteClean of a line held in M or O

    // REMOTE HOME
    int unsigned link_lat_min = 10;  // cycles from a link request's arrival to its answer
    int unsigned link_lat_max = 30;
    int unsigned link_bp_pct = 0;  // cycles a ready LSNP, LRSP in or LDAT in flit is held back
    int unsigned link_out_bp_pct = 0;  // LREQ, LRSP out and LDAT out credit returns given a long delay
    int unsigned link_credit_delay = 2;
    int unsigned link_req_credits = 8;  // LREQ buffers of the remote home
    int unsigned link_retry_pct = 0;  // first sends answered RSP_RETRY_ACK
    int unsigned link_grant_delay = 40;  // cycles from a retry to its credit grant, at most
    int unsigned link_err_pct = 0;  // reads and upgrades answered RSP_COMP with err
    int unsigned link_data_err_pct = 0;  // grants whose data is flagged with err
    int unsigned link_grant_e_pct = 70;  // ReadShared granted E when no remote agent holds the line
    int unsigned link_dirty_pct = 50;  // ReadUnique granted M with a remote agent's dirty line
    int unsigned link_ready_delay = 300;  // cycles from reset to link_ready_i
    int unsigned ra_rate = 0;  // remote agent operations started per 1000 cycles
    int unsigned ra_stash_pct = 5;  // of those, stash offers to the link agent
    int unsigned ra_odd_pct = 0;  // snoops that the home rules would not send, as after a broadcast
    int unsigned ra_fwd_pct = 60;  // forwarding snoops where the owner is the link agent
    int unsigned remote_pct = 25;  // random lines that are remote

    function void read_plusargs();
      void'($value$plusargs("seed=%d", seed));
      void'($value$plusargs("agents=%d", agents));
      void'($value$plusargs("mem_lat_min=%d", mem_lat_min));
      void'($value$plusargs("mem_lat_max=%d", mem_lat_max));
      if ($value$plusargs("mem_lat=%d", mem_lat_min)) mem_lat_max = mem_lat_min;
      void'($value$plusargs("axi_ready_pct=%d", axi_ready_pct));
      void'($value$plusargs("axi_rd_err_pct=%d", axi_rd_err_pct));
      void'($value$plusargs("axi_wr_err_pct=%d", axi_wr_err_pct));
      void'($value$plusargs("in_bp_pct=%d", in_bp_pct));
      void'($value$plusargs("out_bp_pct=%d", out_bp_pct));
      void'($value$plusargs("out_credit_delay=%d", out_credit_delay));
      void'($value$plusargs("out_credits=%d", out_credits));
      void'($value$plusargs("fwd_delay=%d", fwd_delay));
      void'($value$plusargs("idle_limit=%d", idle_limit));
      void'($value$plusargs("max_cycles=%d", max_cycles));
      void'($value$plusargs("ops=%d", ops));
      void'($value$plusargs("lines=%d", lines));
      void'($value$plusargs("verbose=%d", verbose));
      void'($value$plusargs("mixed_atomics=%d", mixed_atomics));
      void'($value$plusargs("stash_pct=%d", stash_pct));
      void'($value$plusargs("stash_accept_pct=%d", stash_accept_pct));
      void'($value$plusargs("wclean_pct=%d", wclean_pct));
      void'($value$plusargs("link_lat_min=%d", link_lat_min));
      void'($value$plusargs("link_lat_max=%d", link_lat_max));
      if ($value$plusargs("link_lat=%d", link_lat_min)) link_lat_max = link_lat_min;
      void'($value$plusargs("link_bp_pct=%d", link_bp_pct));
      void'($value$plusargs("link_out_bp_pct=%d", link_out_bp_pct));
      void'($value$plusargs("link_credit_delay=%d", link_credit_delay));
      void'($value$plusargs("link_req_credits=%d", link_req_credits));
      void'($value$plusargs("link_retry_pct=%d", link_retry_pct));
      void'($value$plusargs("link_grant_delay=%d", link_grant_delay));
      void'($value$plusargs("link_err_pct=%d", link_err_pct));
      void'($value$plusargs("link_data_err_pct=%d", link_data_err_pct));
      void'($value$plusargs("link_grant_e_pct=%d", link_grant_e_pct));
      void'($value$plusargs("link_dirty_pct=%d", link_dirty_pct));
      void'($value$plusargs("link_ready_delay=%d", link_ready_delay));
      void'($value$plusargs("ra_rate=%d", ra_rate));
      void'($value$plusargs("ra_stash_pct=%d", ra_stash_pct));
      void'($value$plusargs("ra_odd_pct=%d", ra_odd_pct));
      void'($value$plusargs("ra_fwd_pct=%d", ra_fwd_pct));
      void'($value$plusargs("remote_pct=%d", remote_pct));
      if (link_lat_max < link_lat_min) link_lat_max = link_lat_min;
      if (link_req_credits > OutCreditMax || link_req_credits == 0) link_req_credits = OutCreditMax;
      if (agents > NumAgents || agents == 0) agents = NumAgents;
      if (mem_lat_max < mem_lat_min) mem_lat_max = mem_lat_min;
      if (out_credits > OutCreditMax) out_credits = OutCreditMax;
      if (stash_pct > 100) stash_pct = 100;
      if (stash_accept_pct > 100) stash_accept_pct = 100;
      if (wclean_pct > 100) wclean_pct = 100;
    endfunction
  endclass

  typedef class fb_fabric;
  typedef class fb_tests_closure;

  `include "fb_agent.svh"
  `include "fb_fabric.svh"
  `include "fb_axi_mem.svh"
  `include "fb_remote_home.svh"
  `include "fb_apb.svh"
  `include "fb_env.svh"
  `include "fb_cover_watch.svh"
  `include "fb_tests.svh"
  `include "fb_tests_req.svh"
  `include "fb_tests_cfg.svh"
  `include "fb_tests_cases.svh"
  `include "fb_tests_closure.svh"
  `include "fb_tests_race.svh"
  `include "fb_tests_drain.svh"
  `include "fb_tests_move.svh"
  `include "fb_tests_perf.svh"
  `include "fb_tests_lost.svh"
  `include "fb_tests_stash.svh"
  `include "fb_tests_stash_mix.svh"
  `include "fb_tests_stash_close.svh"
  `include "fb_tests_offline_sa.svh"
  `include "fb_tests_wclean.svh"
  `include "fb_tests_map.svh"
  `include "fb_tests_chain.svh"
  `include "fb_tests_link.svh"
  `include "fb_tests_lsnp.svh"
  `include "fb_tests_rules.svh"
  `include "fb_tests_share.svh"
  `include "fb_tests_reserve.svh"
  `include "fb_tests_admit.svh"
  `include "fb_tests_status.svh"
  `include "fb_tests_commit.svh"

endpackage
