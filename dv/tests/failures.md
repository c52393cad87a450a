# Top-level test failures

Each case below was seen against the RTL in the work tree at the time of the run, in the simulator, Large build,
with the testbench file list, the RTL file list and the C reference model. Expected behavior is taken from the
interface and protocol specifications (Interface, "Clock and reset" and "Credits"; Protocol, "Agent rules",
"Home rules") and from the reference model. Cycle numbers count testbench clock cycles from time zero, with reset
released at cycle 10.

## F1. RSP in credits returned during SF initialization

- Test and seed: every test in both builds, for example `top_rs_basic` seed 1.
- Stimulus: reset for 10 cycles, then no traffic.
- Expected: no input credit on any channel before SF initialization has finished, which is at least 256 cycles
  after reset (Interface, "Credits": the first input credit no earlier than the cycle after initialization ends).
- Seen: `rsp_in_credit_o` pulses in cycles 13 to 20, eight credits, 3 cycles after reset release. REQ credits
  start near cycle 278 as expected.
- Status: not seen in the latest run of the suite, in which the named tests pass.

## F2. Extra RSP_COMP after a forwarded ReadShared

- Test and seed: `top_rs_basic` seed 1, and every test with a forwarded read (`top_rs_states`, `top_evict`,
  `top_evict_crossing`, `top_victim`, the `top_rs_random` runs, `top_reset_midtraffic`, `top_latency`), in both
  builds.
- Stimulus: agent 0 ReadShared of line 0x2803 (miss, E grant), then agent 1 ReadShared of the same line.
- Expected: SNP_SHARED_FWD to agent 0, agent 0 forwards DAT_COMP_DATA (S) to agent 1 and answers
  RSP_SNP_RESP_FWDED, agent 1 sends RSP_COMP_ACK, and the transaction is over. The requester gets nothing from the
  home (Protocol, request table: ReadShared is answered by DAT_COMP_DATA with S or E only).
- Seen: REQ at cycle 398, SNP_SHARED_FWD at 408, RSP_SNP_RESP_FWDED at 409, forwarded data at 412, CompAck at 413,
  then RSP_COMP to agent 1 (txn 0, slot 1, state I) at cycle 421. The reference model stops the test there because
  agent 1 has no request outstanding.
- Status: not seen in the latest run of the suite, in which the named tests pass.

## F3. Snoop response data from an eviction buffer is not written to memory

- Test and seed: `top_evict_crossing` seed 1 (round 15), with the extra RSP_COMP of F2 ignored in a local copy of
  the testbench so that the run goes on. The random runs show the same loss as stale data, for example
  `top_rs_random_s3` seed 3 (line 0x1200, agent 3 gets the old memory value in cycle 1217).
- Stimulus: agent 3 ReadUnique of line 0x3984f and a store (M), agent 7 ReadShared of the line at cycle 2603,
  agent 3 EvictDirty at cycle 2610.
- Expected: agent 3 answers SNP_SHARED_FWD from its eviction buffer with a clean forward to agent 7 and
  DAT_SNP_RESP_DATA (state I, fwd_state S) to the home. The home writes that data to memory (Protocol, "Data and
  grants": every data message in a snoop response is written to memory) and answers the stale EvictDirty with
  RSP_COMP.
- Seen: SNP_SHARED_FWD at 2613, both DAT_SNP_RESP_DATA flits at 2614 and 2615, RSP_COMP to the EvictDirty at 2637,
  but no AXI write to the line ever. After all agents flush, memory word 2 of the line holds the initial pattern
  0xc311c2e0 instead of 0x00000008, the value agent 3 stored.
- Status: not seen in the latest run of the suite, in which the named tests pass.

## F4. Streaming rate below target

- Test and seed: `top_stream` seed 1, memory latency 120 cycles.
- Stimulus: 64 agents, each with up to two ReadShared misses to fresh lines in flight and clean evictions to keep
  six lines, no backpressure.
- Expected: at least 0.45 lines per cycle over the 6,000-cycle window.
- Seen: 0.164 lines per cycle. Every line value and the final memory image (1,469 lines) matched the reference
  model, so only the rate fails.
- Status: not seen in the latest run of the suite, in which `top_stream` passes at 0.494 lines per cycle.

## F5. RTL immediate assertions fail at time zero

- Test and seed: every test in the four-state simulator.
- Stimulus: none, the failures come before the first clock edge.
- Expected: assertions are quiet while inputs are unknown before reset.
- Seen: `rtl/fb_secded_dec.sv` line 58 (64 instances), `rtl/fb_sf_victim.sv` line 111 and `rtl/fb_sf_sweep.sv`
  lines 190 and 192 fail at time 0. The simulator counts them as errors, so every run exits with status 1 even
  when the testbench passes.
- Status: not seen in the latest run of the suite, in which the named tests pass.

## F6. Atomic result carries the new line with every byte enable set

- Test and seed: `top_atomic` seed 1, and every test with a far atomic (`top_excl`, `top_dirty_requester`,
  `top_axi_errors`, `top_cfg_retune`, `top_all_random`, `top_all_random_s6`).
- Stimulus: agent 0 Atomic ATOMIC_SWAP, 32-bit operand 0x87654321 at offset 0 of line 0x640a0, a miss.
- Expected: two DAT_ATOMIC_RESULT flits with the old value 0x8aecb2a3 (the memory line) in bytes 0 to 3 of flit 0
  and byte enables 0x0000000f on flit 0 and 0 on flit 1 (Protocol, "Far atomics").
- Seen: REQ at cycle 286, RSP_COMP_DBID at 394, operand flits at 395 and 396, result flits at 404 and 405 with every
  byte enable set. Bytes 0 to 3 of flit 0 hold 0x87654321, the operand, and the other bytes the memory line, so the
  slice returns the new line instead of the old value.
- Status: not seen in the latest run of the suite, in which the named tests pass.

## F7. A third DAT_ATOMIC_RESULT flit after the result

- Test and seed: `top_atomic` seed 1, and the same tests as F6.
- Stimulus: as in F6.
- Expected: exactly two result flits, flit 0 then flit 1 (Protocol, "Messages": every data message is two flits).
- Seen: after the flits of cycles 404 and 405, a further DAT_ATOMIC_RESULT flit 0 to agent 0, txn 0, slot 0 at
  cycle 411. The agent has no atomic outstanding by then. In `top_axi_errors` (read error on the old line) the extra
  flit comes at cycle 1081, six cycles after the result.
- Status: not seen in the latest run of the suite, in which the named tests pass.

## F8. ECC_CORRECTED counts one error for a lookup that corrects many ways

- Test and seed: `top_ecc_correctable` seed 1.
- Stimulus: the 16 ways of set 502 hold dirty lines of agents 8 to 23. One bit is flipped in each way's row of the
  SF macro model (tag or body bits, found by the test's calibration), then agents 24 to 39 read the 16 lines.
- Expected: every line is served correctly and ECC_CORRECTED and PERF15 each rise by 16, one per corrected
  directory error (Register map, ECC_CORRECTED: "Number of corrected directory errors").
- Seen: the lines are served correctly and later lookups find no error, so every way was corrected, but
  ECC_CORRECTED reads 3 (2 before) at cycle 2728. If one count per lookup is meant, the register map has to say so.

## F9. ReadOnce gets the memory line after the owner sent dirty snoop data

- Test and seed: `top_all_random_s7` seed 7 (line 0x1201, agent 48, cycle 687). The trace below is from the same
  test with seed 6.
- Stimulus: agent 10 ReadShared of line 0x2a00 (miss, cycle 312), agent 39 ReadUnique (cycle 339) and agent 20
  ReadOnce (cycle 364) wait in the line's chain. Agent 39 gets E forwarded by agent 10 and stores (M).
- Expected: SNP_CLEAN_SHARED to agent 39, which keeps E and sends its dirty line, then DAT_COMP_DATA with state I and
  that snoop data to agent 20 (Protocol, "ReadOnce and CleanShared" and "Data and grants").
- Seen: SNP_CLEAN_SHARED at cycle 464, DAT_SNP_RESP_DATA flits at 465 and 466, then DAT_COMP_DATA to agent 20 at
  485 and 486 holding the old memory line (word 6 is 0xda313df9, agent 39 wrote 0x00000002). No memory read was
  issued for that slot. A directed ReadOnce behind a ReadUnique in `top_read_once_clean` does not show it.
- Ruling: the reference model was stricter than the protocol, and it has been corrected. Protocol, "ReadOnce and
  CleanShared" answers a ReadOnce on an SD or UX entry with the snoop data or memory, and Protocol, "Snoops on a
  cached line" lets the owner keep E after SNP_CLEAN_SHARED. An owner in E may write without asking the home
  (Protocol, "Agent states"), so it can store again before the ReadOnce data reaches the requester. The model
  compared the ReadOnce data with the line value at delivery. It now also records the line value at the moment an
  owner answers SNP_CLEAN_SHARED and accepts either value. A write through the home (WriteUnique, atomic) after
  that answer drops the recorded value.
- Legal case that failed before the correction: `top_cfg_retune` seed 1, line 0x1201. Agent 36 gets E at cycle
  2420 and stores sequence 5. SNP_CLEAN_SHARED reaches it at cycle 2433, and it answers with its dirty line
  (kept E) at 2434 and 2435, then stores sequence 6 into word 10. The DAT_COMP_DATA to agent 43 at cycles 2451
  and 2452 holds sequence 5 and the older word 10 (0x34933fc4), which is the value at the snoop answer. The
  `top_all_random_s6` seed 6 failure of the previous run (line 0x8200, agent 29, cycle 14509, word 10 one store
  behind) has the same form.
- The trace above is still a failure under the corrected model, because agent 39 answered with dirty data that
  already held its store, and agent 20 got the memory line without it.
- Status: not seen in the latest run of the suite, in which `top_all_random_s6`, `top_all_random_s7` and
  `top_cfg_retune` pass.

## F10. Assertion in fb_atomic fails under mixed traffic

- Test and seed: `top_all_random` seed 5 and `top_all_random_s6` seed 6.
- Stimulus: random traffic of every request type, far atomics included.
- Expected: no RTL assertion fails.
- Seen: the simulator reports a failed concurrent assertion at `rtl/fb_atomic.sv` line 414 in `tb_top.dut.u_atomic`,
  first at time 4145 (cycle 414) with seed 6, before the reference model stops the run on F6.
- Status: not seen in the latest run of the suite, in which both tests pass.

## F11. An RSP flit sent during SF initialization is taken as credited

- Test and seed: `top_credit_overrun` seed 1.
- Stimulus: 40 cycles after reset release, before any credit is due, one REQ flit, one RSP_COMP_ACK and one
  DAT_SNP_RESP_DATA flit are sent in three cycles with no credit.
- Expected: all three are dropped, the first is logged as ERR_CREDIT_OVERRUN with an overflow count of 2, and no
  credit is returned for them (Interface, "Credits").
- Seen: because of F1 the slice had already returned eight RSP credits, so it consumed the RSP flit and returned a
  ninth credit at cycle 53, which the fabric model refuses. The REQ and DAT overruns could not be checked further.
- Status: not seen in the latest run, in which the test passes now that F1 is gone.

## F12. Sweep assertion fails in Verilator during a way disable

- Test and seed: `top_way_enable` seed 1, run in Verilator 5.052 with the `make test-verilator` options
  (random initial state). The same test in the simulator does not report it.
- Stimulus: background random traffic of agents 0 to 15, then a commit that disables way 3.
- Expected: no RTL assertion fails.
- Seen: `a_op_stable` at `rtl/fb_bi_sweep.sv` line 158 in `tb_top.dut.u_backinv.u_sweep.g_pipe[1]` fails first at
  time 3045 (cycle 304), shortly after the commit, and again every few tens of cycles until the error limit stops
  the run.

## F13. Transfer during reset reported at cycle 0 in Verilator

- Test and seed: `top_ru_upgrade` and `top_ecc_uncorrectable` seed 1 in Verilator 5.052 with random initial state.
  The simulator runs of the same tests do not report it.
- Stimulus: none, the report comes before the first request.
- Expected: every valid and credit output is low while reset is asserted (Interface, "Clock and reset").
- Seen: the testbench check "slice offered or accepted a transfer during reset" fires once at cycle 0, while
  `rst_ni` is low from time 0. Whether an output is really high before the first clock edge or the check samples
  the random initial state has not been worked out.
- Ruling: a testbench fault at power-up. With `rst_ni` low from time 0, a random initial value of 0 gives no
  falling edge. Driving a falling edge at 1 ns was not enough. In Verilator with random initial state the slice
  outputs stayed high from 2 ns to the first rising clock edge at 5 ns and were low from 6 ns, so the flops took
  their reset only at that edge, which is the edge the check sampled. With every initial value set to 1, the same
  falling edge cleared every output at once without a clock. We read this as an internal reset net that starts
  low in a two-state simulator and never falls, and not as a synchronous reset. This was judged from the ports
  only.
- Correction: the testbench drives `rst_ni` high at time 0 and low at 1 ns, and the reset check starts at the
  second rising edge with reset asserted. A reset asserted later, as in `top_reset_midtraffic`, is checked from
  its first edge. Interface, "Clock and reset" still rules for the outputs.
- Status: with the correction, `top_ru_upgrade`, `top_ecc_uncorrectable`, `top_rs_basic`, `top_reset_midtraffic`
  and `top_evict_coarse_late` pass in Verilator 5.052 (`+verilator+seed+1`, `+verilator+rand+reset+2`), and
  `top_rs_basic` passes with Verilator seeds 2 to 5. The rest of the suite was not run in Verilator.

## F14. Offline operation finishes while a CleanInvalid snoop of the agent waits

- Test and seed: `top_case_offline_cleaninvalid_snoop` seed 1 (from the model case of the same name).
- Stimulus: agent 0 holds line 0x45121d in M. SNP credit returns are withheld and the slice's SNP credits are used
  up by a ReadUnique of agent 48 on another line with 16 sharers. Agent 1 sends CleanInvalid of the line at cycle
  2380, and agent 0 is committed offline about 50 cycles later.
- Expected: the sweep leaves the way pending while the CleanInvalid holds it, and STATUS shows done only after the
  CleanInvalid has completed, which needs agent 0's snoop answer (Protocol, "Sweeps" and "Reconfiguration seen by
  agents").
- Seen: STATUS reads 0x00000005 (idle, done) by cycle 3501 while no snoop can leave the slice, so agent 0 still
  holds its dirty line when the operation reports done.
- Status: not seen in the latest run of the suite, in which the test passes.

## F15. Offline operation finishes while a victim snoop of the agent waits

- Test and seed: `top_case_offline_victim_snoop` seed 1 (from the model case of the same name).
- Stimulus: agent 0 holds line 0x460223 in M as the only UX entry of a full set, and the other ways hold clean
  shared lines. SNP credits are used up as in F14. Agent 1 reads line 0x468223 of the same set at cycle 4306,
  which takes a victim, and agent 0 is committed offline about 50 cycles later.
- Expected: STATUS stays busy until agent 0 has answered the victim's SNP_CLEAN_INVALID and the back-invalidation
  has freed.
- Seen: agent 1 gets its line (CompAck at 4418), and STATUS reads 0x00000005 by cycle 5427 while SNP returns are
  still withheld and agent 0 still holds its dirty line.
- Status: not seen in the latest run of the suite, in which the test passes.

## F16. One SNP credit left unused

- Test and seed: `top_case_offline_cleaninvalid_snoop` and `top_case_offline_victim_snoop` seed 1.
- Stimulus: SNP credit returns are withheld from the fabric after the slice holds all 15, then a ReadUnique needs
  16 snoops.
- Expected: the slice sends 15 snoops, one per credit it holds (Interface, "Credits"). This is not a stated rule
  for the last credit, so the case is recorded as an observation.
- Seen: 14 SNP_UNIQUE flits (cycles 2265 to 2278 in the first test), then nothing while the fabric model counts
  one credit still held by the slice.

## F17. Tracker CAM assertion fails at time 0 with every initial value set to 1

- Test and seed: `top_rs_basic` seed 1 in Verilator 5.052 with `+verilator+rand+reset+1`, which is not the
  `make test-verilator` setting. It was run only to study F13.
- Stimulus: none, the failure comes before the first clock edge.
- Expected: assertions are quiet before reset has acted, as for F5.
- Seen: the immediate assertion at `rtl/fb_trk_cam.sv` line 119 in `tb_top.dut.u_tracker.u_cam` fails at time 0.
  With `+verilator+error+limit+1000` the run goes on and the test passes.
