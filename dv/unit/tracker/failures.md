# Tracker unit test failures

Each case was seen against the tracker RTL in the work tree at the time of the run, in the Large build, in
Verilator and in the simulator named in the tools notes. The Small build shows the same failures in Verilator.
Cycle numbers count rising clock edges from time zero, with reset released at cycle 4. Where the two simulators
differ, both numbers are given. Expected behavior comes from the protocol notes ("Home rules", "Data and grants",
"Snoops on an eviction buffer") and from the architecture ("Transaction flow and ordering", "SF pipe").

The testbench plays every unit around the tracker, so a pipe result below is what the testbench answered, not what
fb_sf_pipe would answer. Runs with `+only=NAME` repeat one case of `tracker_same_cycle_victim` alone.

## T1. RSP_COMP sent to the requester of a forwarded ReadShared

- Test and seed: `tracker_completion` seed 4, also `tracker_chain` seed 2 and every `tracker_random` seed.
- Stimulus: ReadShared from agent 2, line 0x14861, class 1, admitted at cycle 8. The lookup is answered with hit,
  prior state UX, `data_src` DATA_FORWARD, `snoop_sent`, `need_comp_pass`, `need_comp_ack`, `cancel_spec`,
  `grant` S and `rsp_op` RSP_COMP. Snoop summary: forwarded, owner kept S.
- Expected: no RSP flit to the requester. The owner forwards DAT_COMP_DATA, and ReadShared is answered by
  DAT_COMP_DATA only.
- Seen: RSP_COMP with state I and slot 0 to agent 2 at cycle 39 (44 in the simulator), after the completion pass.
- Status: `tracker_completion`, `tracker_chain` and every `tracker_random` seed pass in both simulators on the current RTL.

## T2. Dirty snoop data of a forwarded ReadUnique is never written

- Test and seed: `tracker_completion` seed 4, and every `tracker_random` seed, where it is the first fault that
  frees an entry early.
- Stimulus: ReadUnique from agent 9, line 0x18068, class 0, admitted at cycle 529. The lookup is answered with hit,
  prior state UX, DATA_FORWARD, `snoop_sent`, `need_comp_ack`, `cancel_spec`, grant E, no completion pass and
  `write_memory` clear (the owner was evicting, which the pipe cannot know at P4). Two DAT_SNP_RESP_DATA
  arrivals reach the slot, then `snp_done` with `data_to_home` and `dirty` set. CompAck follows.
- Expected: `mem_wr` for slot 0 after `snp_done`, and the entry held until `mem_wr_done`. Every data message that
  reaches the home in a snoop response is written to memory.
- Seen: no `mem_wr`. `release_valid_o` for class 0 at cycle 555 (557), and slot 0 is given to another request
  later. The only dirty copy is lost. When the completion pass result of a forwarded ReadShared carries
  `write_memory`, the write is made, so the write seems to follow `write_memory` alone and not `data_to_home`.
- Status: `tracker_completion` and every `tracker_random` seed pass in both simulators on the current RTL.

## T3. Lookup reissued before the back-invalidation of a wait_backinv result

- Test and seed: `tracker_same_cycle_victim` seed 3, case `wait_backinv`.
- Stimulus: ReadShared from agent 12, line 0xf04b, admitted at cycle 9. Its lookup is answered at cycle 14 with
  `wait_backinv` set. From cycle 15 a back-invalidation entry for the line is shown on `bi_line_valid_i`, and it
  is released 10 to 40 cycles after it is first shown.
- Expected: no lookup for the request until `bi_release_valid_i` for its line.
- Seen: the lookup is reissued on the hi port at cycle 22 while the line is still shown as under
  back-invalidation. A second pass at that time would miss and read memory before the dirty data is written.
- Status: `tracker_same_cycle_victim` passes in both simulators on the current RTL.

## T4. Stale lookup result after a victim query in the issue cycle

- Test and seed: `tracker_same_cycle_victim` seed 3, case `one cycle after, plain miss`.
- Stimulus: ReadShared from agent 7, line 0xf839, admitted at cycle 11 with its speculative read. At cycle 12
  its lookup is taken on the lo port of pipe 1, and in the same cycle pipe 1 sends `victim_query` for the same
  line. `p5_victim` follows at cycle 13 and the back-invalidation entry from cycle 13 until cycle 53. The lookup
  comes back at cycle 16 as an allocating miss (hit, prior state I, DATA_MEMORY, grant E).
- Expected: the entry is marked by the victim compare, so that result is discarded, the speculative read is
  cancelled, and the request looks up again after the release.
- Seen: the tracker assertion at rtl/fb_trk_entry.sv line 373 fails at cycle 16, and the one at line 369 in
  every later cycle (Verilator stops at the first). The simulator runs on: the request never looks up again, the
  tracker issues a demand read and sends data from the stale pass, and the entry is never freed. The same case
  passes when the lookup is answered with REPLAY_HIT_VICTIMIZED (case `one cycle after`).
- Status: `tracker_same_cycle_victim` passes in both simulators on the current RTL.

## T5. RSP out queue overflows while credits are withheld

- Test and seed: `tracker_rsp_merge` seed 5.
- Stimulus: the fabric returns no RSP out credit until cycle 60. From cycle 7 one EvictClean is admitted per cycle
  (40 in all, each answered RSP_COMP) while the ingress offers 40 responses on `ing_rsp_*`.
- Expected: responses wait for credits, `ing_rsp_ready_o` holds the ingress back as needed, and every response
  leaves exactly once, each on a credit.
- Seen: the assertion at rtl/fb_trk_port.sv line 75 fails at cycle 19 (Verilator stops there). The simulator
  runs on and reports it 35 times up to cycle 552. Once credits arrive, flits carry fields of different
  responses (RSP_COMP to agent 12 with slot 0 at cycle 67, RSP_COMP to agent 0 with slot 1 at cycle 94), later
  RSP_COMP flits go to agent 0 with txn 0 and slots of other requests, and the responses of the EvictClean
  requests from agents 1 to 4 never leave.
- Status: `tracker_rsp_merge` passes in both simulators on the current RTL.

## Weaknesses seen by probes

These do not fail a test as it stands.

- `busy_ways_o` also shows the way of an entry whose first pass missed (`hit` clear), for example an EvictDirty
  that missed in `tracker_random` seed 11 at cycle 15. The check allows it. Way 0 can be held busy for no entry.
- `agent_busy_o` rises two cycles after admission. The check allows a two-cycle lag.
- A lookup that is waiting on a pipe port is withdrawn when its line is picked as a victim in that cycle. This
  breaks the rule that a port holds its op until it is taken, but it keeps the entry from looking up during the
  back-invalidation. The hold assertion makes an exception for it.
- `buf_clear_valid_o` comes one cycle after admission.

## Limits of the testbench

- `admit_clear_o` is checked both ways only where the testbench knows the state of the line. When the last
  transaction on the line is complete but its release is not yet tied to it (`release_valid_o` names only a
  class), either value is accepted. A successor admitted in the cycle in which its flagged head frees falls in
  this gap, so `tracker_admit_dropped` checks it in a case of its own.
- The pipe model takes an admitted lookup only when neither issue port of its pipe offers an op, and then at
  `take_pct` or as a case asks. It does not model the sweep share, the P5 bank conflict or the hold registers
  of the pipe.
