# Firebrat-HN home node slice

Firebrat-HN is one slice of a distributed directory home node. It is the point of
coherence for the lines that hash to it, keeps an inclusive snoop filter over the
private caches of its agents, and is the only AXI4 master to memory for those lines.

```
              APB4                                         AXI4 master
                |                                               |
             fb_cfg ---- active configuration to all units ---- fb_mem_if
                                                                 |
 REQ in --> fb_req_ingress --> fb_tracker <--> fb_sf_pipe x2 (even and odd sets)
 RSP out <-----------------------'   |  ^  \          |
                                     v  |   \         v
 SNP out <------------------------ fb_snoop  \---- fb_backinv (victims, sweeps)
 RSP in  ------------------------------'      \        |
 DAT in  --> fb_databuf <--> fb_atomic          \       |
 DAT out <--     |  '------> fb_mem_if           \      |
                 '------------------------------ fb_link (LREQ, LSNP, LRSP, LDAT)
                                                     |
                                           link port to the remote home
```

## Features

- Two builds: Large (64 agents, 16 ways x 2,048 sets, 96 tracker entries, limited
  pointers overflowing to a coarse vector) and Small (16 agents, 8 ways x 2,048
  sets, 48 tracker entries, precise sharer vector). `rtl/fb_large.f` and
  `rtl/fb_small.f` list their files.
- MOESI agent protocol on credit-flow-controlled REQ, SNP, RSP and DAT channels,
  with 256-bit data flits, direct cache-to-cache transfer, retry with credit grants
  and per-class tracker reservations.
- Two snoop-filter pipes (even and odd sets), each P0 to P7 with every SRAM pin driven
  from a register, SECDED on every entry, pseudo-LRU victims that prefer unique lines,
  back-invalidation of victims and a read-modify-write bypass between operations on
  one set. A new request's lookup is chosen in its admission cycle.
- Speculative memory reads issued in the cycle after admission and cancelled when
  the data is found on chip, and a 128-entry write table that orders reads behind writes.
- Far atomics, exclusive monitors and a migratory-sharing detector.
- Way disable and enable, agent offline and online, and retuning of the migratory
  detector and class reservations while traffic runs, through an APB4 register block
  (`doc/registers.rst`, C header `include/fb_home_slice_regs.h`).
- Cache stashing to a named agent: WriteUniqueFull and WriteUniquePtl with a stash
  target, and StashOnceShared and StashOnceUnique. The home offers the line to the
  target with a stash snoop from a completion pass of its own, once every other snoop
  of the transaction is answered, and the target accepts or declines. An accepted write stash leaves the target in M
  with the memory write skipped. A stash enable mask per agent and four counters sit
  in the register block, and a stash whose target is the requester, offline, masked
  or already named, or whose entry is shared by all or whose set lost a tag, is
  dropped and served as its base request (protocol notes, Cache stashing).
- WriteClean (opcode 15) for every agent: an owner in M or O writes its dirty line to
  memory and keeps a clean copy (M to E, O to S), with the crossings of the protocol
  notes.
- An EvictClean, EvictDirty or WriteClean queued behind a miss that waits for a way or
  a back-invalidation entry is answered RSP_COMP at once and frees its tracker entry,
  because a line without an entry names no agent.
- Forwarding to a remote socket's home node. An address map of eight ranges marks the
  lines whose home is the slice of the same index in the other socket. With the link
  enabled the slice is its socket's proxy for those lines, on a link port of credited
  LREQ, LSNP, LRSP and LDAT channels (`fb_link`). It keeps their SF entries with the
  socket's state (SCU marks clean sharers under a unique socket), sends a link request
  before it decides anything (link first), caps the local grant by the local row,
  writes back with WriteClean, EvictClean and EvictDirty from transactions and
  back-invalidations, answers link snoops from four reserved tracker entries with the
  passing rule, forwards WriteUniqueFull, WriteUniquePtl, atomics, CleanInvalid and
  CleanShared, and drops stashes of remote lines. Requests of the other socket come
  from a gateway agent with reserved tracker entries. The commit that enables the link
  locks the map and the link settings until reset. Register map version 4.

The agent protocol, the ports, the microarchitecture, the test plan and the review
table are in `doc/` (`doc/index.rst` lists them). The tools, their versions and the
commands that call them are described in `tools/README.rst`.

## Status

Release 1.0 holds every unit, request type and reconfiguration of the first
requirements in both builds. Cache stashing, the first item of the later work, is
complete: its specification, the message and pipe models, the RTL in every unit that
the architecture notes name, top-level tests written from the specification, random
tests that reconfigure and inject errors while stashes run, and the layout of every
unit. Every offer leaves from a completion pass of its own, so a lookup that comes
back stale has sent none. No byte of a failed memory read is written to memory by a
partial write, a stash or an atomic. Every test passes apart from three target tests
with stashes in their traffic, the latency test of a remote miss in both builds and one
link snoop test that trips a tracker assertion, all listed under Known issues. No known
data loss or corruption is open. An offline sweep under traffic that stays on one set has no
proven bound, although every one of the random tests completed while its traffic
ran (Known issues).

Every unit of both builds, `fb_link` included, was laid out from the RTL as it stands
(`doc/timing.rst`, Layout with the proxy). Every layout met every check under the
unit-border clock, with its routed netlist equal to its RTL. `fb_mem_if`, which has not changed
since, keeps its earlier layout. No ECO or metal change was made, so no such script is
kept. The netlist of `make synth` passes `make gate-test` in both builds.

Forwarding to a remote socket's home node, the second item of the later work, is
built in every unit that the architecture notes name and is not yet closed. The slice
has its link port with `fb_link` inside, the link enable can be committed, and the
proxy serves remote lines: link first with the socket state, the grant capped by the
local row, the link CompAck, retries, socket write-backs from transactions and
back-invalidations, link snoops in four reserved entries with the passing rule (past
a link-first transaction, a transaction whose only open items are its own link
requests, and a back-invalidation whose only open item is its socket eviction),
forwarded writes, atomics and clean requests, monitors cleared when the socket gives
a line up, and the gateway reserve at the home. It is tested in `tb_top` against a
remote home model and in a new bench of two slices back to back, both written from
the specification. Of these, the remote-miss latency test (9 cycles against 8) and
one link snoop test that trips a tracker assertion still fail (Known issues). Not
done for forwarding: mutant rows drawn over the new lines, and the forwarding figures
of streaming and of the four targets with remote traffic.

## Build and test

Each target writes only under `build/`. The test command is `make test`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `lint/verilator.vlt` |
| `make elab` | synthesis reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make test` (`ONLY=regex` narrows it) | every unit test in `dv/unit/*/`, every top-level test in `dv/tests/top_tests.txt` and every two-slice test in `dv/tests/two_tests.txt`, in the simulator, in parallel |
| `make test-verilator` | the same tests built with Verilator |
| `make coverage` | the tests in Verilator with line, branch and cover-point coverage, merged and reported per file against 90%, and every cover point of the test plan |
| `make formal` | SymbiYosys proofs of the units in `formal/`, and the same properties as concurrent assertions in the simulator |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.md`, for the units in `dv/mutants/enabled.txt` (`MUTANTS_RECORD=1` writes each verdict into the table) |
| `make synth`, `make synth-unit UNIT=name`, `make synth-units` | synthesis at the ASAP7 slow corner, 2.6 ns, with a timing summary, of the whole slice, one unit or all nine units (`SYNTH_BUILD=small` for the Small build); a unit run also fails on a path from an input to an output |
| `make model` | the three Murphi models: the protocol, the SF pipe and the link to a remote socket's home (outside CI) |
| `make model-bites` | copies of the three models, each with one rule taken out by a script in `model/bites` (deliberate test bugs), every one of which must fail (outside CI) |
| `make pnr`, `make pnr-unit UNIT=name` | layout of each unit at both ASAP7 corners, with setup, hold, recovery and removal, equivalence of each routed netlist to its RTL, and `make gate-test` (`SYNTH_BUILD=small` for the Small build, outside CI) |
| `make gate-test` | `top_rs_basic` (Large) or `top_latency_small` (`SYNTH_BUILD=small`) on the netlist of `make synth`, started from X, with every control output checked after reset (`GATE_TEST=name` picks another test of the build) |

Layout is done unit by unit, because the whole slice synthesizes to more than
480,000 cells in `make synth`, far more than the 40,000 up to which a block is laid
out whole. The runs are described in `doc/timing.rst`.

CI runs `bash .ci/run`, which checks its tools and installs what is missing. It runs
`make lint`, `elab` and `formal` side by side, then `make mutants`, `coverage` and
`test` side by side, each with half of the cores and its own log under `build/ci/`.
The logs are then printed whole in that order, each with its verdict and wall time,
and the output ends with the line `N passed, N failed` of `make test`. The script
fails if any target fails or cannot run. A test, a mutant row or a coverage shortfall
listed in `dv/tests/known_issues.txt` still runs, and is reported on its own line
without failing its target. A test entry names its simulator, its build and the first
failure line it expects, so a listed test that fails in another way, or passes, fails
its target.

## Measured results

Figures of `make test` in the simulator (seed 1, Large build unless named), `make
coverage`, `make mutants`, `make formal`, `make lint` and `make elab` as `bash .ci/run`
ran them on a clean clone of commit `3f92720` with an empty HOME (3,581 s on 8 cores
that another test run shared for part of the time). Every target passed. Later commits
change documents only. `make model` and `make model-bites` are from the
message model of `4aa6e37` and `28a55a2` (the pipe and link models are unchanged since
the stashing closure). `make synth`, `make synth-units`, `make gate-test` and the unit
layouts are from the commits that `doc/timing.rst` names (Layout with the proxy), whose
RTL of each unit is that of these sources.
`doc/verification.rst` gives the test and coverage results.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Unloaded latency, REQ at the port to first SNP or AR at the port | at most 8 cycles | 8 cycles to SNP, 4 to AR (both builds) with speculation on, as after reset. With speculation off a miss issues its AR at its first pass, 10 cycles after the REQ flit | `make test` (top_latency, top_latency_small, top_perf_latency_spec_off, top_perf_latency_spec_off_small) |
| The same with stashes among the requests | at most 8 cycles | 8 to SNP and 4 to AR for plain requests, 4 to AR and 16 to SNP for stashes (both builds), missed (Known issues) | `make test` (top_stash_mix_latency, top_stash_mix_latency_small) |
| Unloaded latency of a remote miss, REQ at the port to LREQ at the port | at most 8 cycles | 9 cycles (both builds), missed (Known issues) | `make test` (top_link_latency, top_link_latency_small) |
| Streaming read misses, 64 agents, 120-cycle memory | at least 0.45 lines per cycle | 0.491 | `make test` (top_stream) |
| The same with 8.5% of REQ flits being stashes | at least 0.45 lines per cycle | 0.441, missed (Known issues) | `make test` (top_stash_mix_stream) |
| Disabling one of 16 ways, saturating random traffic from 64 agents, way valid in 1,280 of 2,048 sets | within 6,000 cycles at 70% of undisturbed throughput | 2,472 cycles at 77.9% | `make test` (top_way_drain_load) |
| The same with 10% stashes in the traffic | within 6,000 cycles at 70% of undisturbed throughput | 2,632 cycles at 76.7% | `make test` (top_stash_mix_way_drain) |
| The same with the other 15 ways at the occupancy of full private caches (512 full sets) | within 6,000 cycles at 70% of undisturbed throughput | 3,684 cycles at 75.0%, 764 entries moved and 516 back-invalidated | `make test` (top_way_drain_full) |
| Disabling one of 16 ways, light random traffic | within 6,000 cycles at 70% of undisturbed throughput | 1,748 cycles at 97.1% | `make test` (top_way_disable) |
| Lock handoff among 8 agents, detector on | at least 30% fewer messages per handoff | 50.0% fewer (both builds), 41.0% fewer with stashes in the traffic (both builds) | `make test` (top_mig_lock_handoff, top_stash_mix_mig_lock_handoff and their Small lines) |
| Read-mostly workload, detector on | at most 2% more messages | 0.04% fewer, 0.00% with stashes in the traffic | `make test` (top_mig_read_mostly, top_stash_mix_mig_read_mostly) |
| Tests | every test passes | 503 passed, 0 failed, and the 6 tests listed as known issues failed as listed (3 with stashes in the target mix, the remote-miss latency in both builds, top_lsnp_ecc_waiting) | `make test` |
| Protocol model, 3 agents, 2 lines, 1-way SF, one stash per run, offer from its own pass, WriteClean and the early answer | no error | 565,506 states in 120 s on a loaded machine, no error | `make model` |
| Protocol model copies without a rule (offer before the other answers, drop after the offline commit, E grant recorded as a sharer, a WriteClean writer that keeps its dirty state or goes from O to E, an early answer behind a miss that waits for its own line) | each fails | each failed | `make model-bites` |
| SF pipe model, P0 to P7 with PA, at most 2 open transactions, a way drain by sweep, stale lookups and a stash on one line | no error | 1,477,027 states in 162 s on a loaded machine (104 s at a lighter load), no error | `make model` |
| SF pipe model copy that offers from the first pass | fails | failed (a stale pass carried an offer) | `make model-bites` |
| Link model: proxy with 2 agents and a 1-way SF, remote home with 1 agent, 1 line, at most 7 requests | no error | 1,572,846 states in 49 s, no error | `make model` |
| Link model copies without a rule (link first, grant cap, link-snoop pool, monitor clear, passing of an EvictClean, StoreExcl re-check) | each fails | each failed | `make model-bites` |
| Whole slice at 2.6 ns, ASAP7 slow corner (synthesis estimate) | no negative slack | Large +101 ps (728,940 cells), Small +105 ps (390,969 cells) | `make synth` |
| Each unit alone at 2.6 ns under budgets that add up across every border (synthesis estimate) | no negative slack, no path through a unit without a register | every unit met in both builds, from 0 ps (`fb_snoop` Small) to +93 ps (`fb_mem_if` Small), no such path, no fault of the registered-output check | `make synth-units` |
| Each unit laid out at 2.6 ns, WC and BC corners, both builds | every net routed, no DRC, no negative setup, hold, recovery or removal slack, netlist equal to RTL | every unit of the slice and `fb_link` met every check in each build. The least setup slack at WC is +0.5 ps (`fb_tracker` Large) | `make pnr-unit UNIT=name` for each unit |
| Whole-slice netlist in the simulator | one top-level test passes, every control output known after reset from X | top_rs_basic passes on the Large netlist and top_latency_small on the Small netlist, every listed control output, the link port's included, known in every cycle after reset | `make gate-test` |
| Line and branch coverage of the RTL, and the test plan's cover points | 90% each, every cover point hit | 99.2% lines, 98.3% branches, 110 of 111 cover points (link_uncorrectable_waiting listed), 502 tests merged (the 7 tests that failed as listed are left out) | `make coverage` |
| Formal proofs, and the same properties in the simulator | every proof passes | every proof and both builds' property wrappers passed | `make formal` |
| Mutants | every row killed, at most two waived | 72 rows: 68 killed, M58 proved equivalent by eqy, M24 and M30 waived as equivalent by reading, M76 (the count of reclaimed gateway grants) survives and is listed. Four rows left the table because the proxy rewrote their lines (M34, M43, M66, M68) and one because the gateway was taken out of the class candidates (M23), no rows were drawn over the proxy's lines, and eight (M80 to M87) over the gateway and reservation-status lines of the ingress and the configuration block | `make mutants` |

Stashing figures (no targets), `make test` (top_stash_stream), one I/O agent stashing
to eight targets:

| Stream | Lines per cycle | First reads of the targets that hit | Tracker cycles per accepted stash |
|---|---|---|---|
| 400 write stashes | 0.298 | 100.0% | 163 |
| 200 StashOnceShared misses | 0.469 | 83.5% | 173 |

## Known issues

Failing tests, surviving mutant rows and coverage shortfalls are listed one a line,
with their reason, in `dv/tests/known_issues.txt`. Beyond that list:

- Three targets of the requirements are missed with stashes in the traffic mix
  (`dv/tests/known_issues.txt`). A WriteUniqueFull stash that misses reads nothing and
  snoops nobody, so its first SNP is its offer, 16 cycles after the REQ flit against
  the 8-cycle latency target (top_stash_mix_latency and its Small line), because the
  offer leaves from the offer pass, one more trip through the tracker's issue port and
  the pipe. Every other request, stashes included, issues its AR within 4 cycles or its
  first SNP within 8. With 8.5 percent of REQ flits being stashes, 64 agents streaming
  read misses move 0.441 lines per cycle against 0.45 (top_stash_mix_stream). The same
  targets without stashes are met.
- An offline sweep under traffic that stays on one set has no proven bound. A way that
  the sweep finds busy stays pending, and a new transaction can take it again between
  two visits once its holder has finished. Ways found idle are now done for good, which
  let every offline operation of the random stash tests complete while the traffic ran
  (protocol notes, Sweeps). A bound needs the flagged transaction to keep its tracker
  entry until the next visit of its set, which is not built.
- The offline sweep over an SA entry (SW-2 in `doc/design_review.rst`) is checked by
  one directed test that writes the SA entry through the SF backdoor. No test at the
  ports makes an entry stay SA because the back-invalidation port was taken.
- A WriteUniquePtl stash whose old line failed its read while its entry also turned SA
  writes with the byte enables as strobes by the rule of the slot (ST-7), but no test
  makes the two meet.
- A stale first pass that the tracker's own check catches, and that the pipe did not
  replay, would count a stash drop in PERF21 and the lookup after it could count the
  drop again (by reading the SF pipe and the tracker). No sequence at the ports was
  found that makes such a pass.
- A plain WriteUniquePtl still reads the old line when its entry has a possibly dirty
  owner, and its data buffer id waits for that read, although a write with no snoop
  data goes to memory with its byte enables as strobes and does not need it. This
  costs latency, not data.
- The unloaded latency of a remote miss, REQ flit to LREQ flit at the port, is 9
  cycles in both builds against the 8-cycle target (top_link_latency and its Small
  line). One attempt loaded the tracker's LREQ port from the entry's next state and
  reached 8 cycles, but with it two_random_s2 granted a stale line, and it was not
  merged.
- sf_pipe_random (Large) makes no all-busy replay in the Verilator build, so its reach
  check fails there (`dv/tests/known_issues.txt`), while the simulator reaches six with the
  same seed. Its stimulus was not analyzed.
- In top_lsnp_ecc_waiting a concurrent assertion of the tracker entry fails for about
  110 cycles while a ReadUnique whose link answer came after its entry lost its body
  goes through the broadcast, the socket EvictClean and a second link ReadUnique. What
  the ports show matches the protocol notes. The cause is not found.
- A miss of a remote line in a tag-lost set sends its link request from socket I and
  broadcasts at the pass after the answer, where the protocol notes broadcast first,
  then send the socket eviction and proceed with socket I (protocol notes, Decisions).
  No test makes a tag-lost remote set.
- The layout of `fb_tracker` in the Large build meets setup at WC by only 0.5 ps (`make
  pnr-unit UNIT=fb_tracker` on `2c08cba`), so a small change of the unit can break it. Its
  worst paths start at the link snoop input (`lsnp_i`), which leaves a queue read port of
  `fb_link` and so keeps the default budget.
- No test takes the gateway agent offline while it holds credit grants, so the count of
  its reclaimed grants is not exercised (mutant M76 survives, listed).
- Forwarding is not closed. No mutant rows were drawn over the new lines, and the
  forwarding figures (64 agents streaming read misses to remote lines, the four targets
  with a quarter of the traffic remote) were not measured.
- A raised class reservation opens to its class as entries free, at the latest once
  the transactions admitted before the commit have closed, whatever the gateway sends
  (register notes, Address map and link). The commit stays in flight until then
  (STATUS.RESERVE_PENDING). It has these weaknesses:
  - The commit that enables the link closes every reservation for a few cycles, even
    with the tracker idle, and is in flight meanwhile.
  - Waiting raises are served lowest class first, so the entries that free go to the
    lowest waiting class until its raise is in force.
  - A raise that waits cannot be withdrawn, because every later commit is rejected
    until it is in force. A transaction that never closes keeps it waiting.
- A retried gateway request is granted on a path of its own, and a class grant goes to
  the class's own candidate when both are ready. Past its reserve, the gateway
  therefore competes for the shared entries only when no other agent of its class is
  ready. Its reserve keeps it from starving. Found by reading, no test measures it.
- `fb_home_slice` hides a back-invalidation entry that a link snoop may pass from the
  lookups of both pipes, not only from the snoop's own lookup. No other lookup of the
  line can be in flight then, by reading, not proven.
- Data flagged with an error on LDAT in is logged once per flit, so a flagged grant
  gives two log entries. Whether `fb_link` and the tracker both log a stray link
  answer as LINK_UNEXPECTED was not checked.
- `fb_trk_entry` (about 940 lines of logic) and `fb_tracker` (about 1,050) are past the
  600-line guide of the house style.
- The remote home model grants a ReadUnique from socket S without snooping the link
  agent first, where the notes have the remote home snoop it, and link snoops in the
  passing tests are sent outside the model's per-line order. The two-slice fabric has
  unbounded queues, so head-of-line blocking in a real fabric is not modelled, and the
  two-slice traffic has no stashes, no LINK_MAP or LINK_ERR_RESP and no gateway taken
  offline.
- The link model leaves out a second line, forwarding snoops on the link, the
  forwarded requests, stashes, retry, errors other than the disabled link, SA and
  tag-lost entries, sweeps, the gateway direction with its reserved entries and the
  joint reset (protocol notes, Model checking, Link model). The argument that socket
  evictions never wait for a way or a back-invalidation entry (FW-6) is made by
  reading, and does not cover a slice with a tag-lost set.
- A commit that makes a line remote while an agent holds it dirty leaves the line's
  entry in place, and every later request for the line is refused, the agent's
  EvictDirty included, so that data has nowhere to go. Software must make a range
  remote only while no agent holds a line in it (register notes, Address map and link).
- The reference model no longer checks when an EvictClean, EvictDirty or WriteClean
  gets RSP_COMP, because an early answer may come before older requests of its line
  are served, and the message model does not reach an early answer that is not first
  behind its head (protocol notes, Model checking).
- A pipe counts as waiting for a back-invalidation entry until it next sends one, also
  when the operation that waited was served another way. In that time the other pipe
  keeps one entry free for it and can hold at most 15 of the 16 entries (architecture
  notes, SF pipe). The pipe-sharing tests (top_share_pipe1_miss, top_share_pipe1_offline
  and their swapped and Small lines) run with seed 1 only.
- The rule that a CleanShared or CleanInvalid answers only after both W beats of its
  collected data is tested for a dirty owner, a tag-lost broadcast and a forwarded
  remote line, and argued by reading for an SA broadcast, where the request waits for
  the back-invalidation entry that writes the data.
- A remote line that the link grants in M and that no local holder takes leaves by
  EvictDirty with the line (two_mixed_s6, tracker_link). Where such a grant is dropped
  before its first pass, as when the entry moves behind a back-invalidation or the
  request is resent, the line may be lost in the same way. This is found by reading
  and no test makes it. That a failed StoreExcl which keeps a shared entry never holds
  M data rests on the protocol notes, and no assertion checks it.
- The reference model's stash drop reasons leave out a remote line and a gateway
  target, so it would not flag an offer for a remote line. The top_rule_stash_remote
  tests check that no offer leaves.
- In top_wclean_overtake the slice held the later ReadUnique until its RSP credits came
  back, so no snoop overtook the RSP_COMP of a WriteClean at the slice ports. A
  WriteClean crossed by a way drain or an SA broadcast is not tested.
- The message model leaves out WriteUniquePtl stashes, the stash enable mask, SA and
  tag-lost drops, monitors, migratory fields, read errors and coarse entries, and
  runs with one stash per run (protocol notes, Model checking).
- The admitted request's valid (`admit_valid_i` of `fb_sf_pipe`) is the one input of
  the P0 choice that neither leaves a register of its driving unit nor is captured at
  the pipe's border. It keeps the default budget of 55 percent and selects only at the
  end of the choice (`doc/timing.rst`, Open issues).
- The offer that `fb_snoop` answers itself as a decline, when its target has become
  unsnoopable, is reached only in the `fb_snoop` unit bench. No sequence at the
  slice ports reaches it, because every online agent is snoopable.

- Layout is done unit by unit, so the wires between units are timed only against the
  10 percent margin that the unit budgets leave on every border. The whole-slice
  synthesis netlist of `make synth`, timed with ideal clocks and no repair, is 284 ps
  short (Large) and 269 ps short (Small), while the synthesis estimate meets by 42 ps
  and 62 ps (`doc/timing.rst`, Layout with the proxy). The unit layouts time these
  paths after repair.
- `link_ready_o` of `fb_link` also feeds `link_ready_i` of `fb_cfg`, which keeps the
  default 55 percent, so that border adds up to 95 percent. It holds because
  `link_ready_o` leaves a register of `fb_link`, by reading the RTL, and no netlist
  check confirms it.
- A lookup that finds every candidate way busy replays on a timer or a
  back-invalidation release for as long as its set stays busy, so it takes pipe slots
  and PERF13 counts each replay (architecture notes, SF pipe).
- Two cover points of the sweep hold (`cover_sweep_hold_end` and
  `cover_sweep_flag_end`, a hold or a flag still standing when the sweep ends) are
  reached only by the tracker unit bench. The slice cannot make them, because the
  sweep ends only after every set has come back complete, and the last operation on
  a set clears its flags and holds.
- Three mutant rows survive as equivalent. M58 (a state written I, whose encoding is
  zero) is proved equivalent by eqy (`dv/mutants/M58.eqy`). The two waivers, M24 and
  M30, rest on reading the RTL: M24 had no equivalence run, and the runs of M30 did not
  finish within 15 and 9 minutes. The draw's stuck-at operator skips `'0` and `1'b0`
  but not enumeration constants encoded as zero, which is how M30 and M58 came to
  change nothing.
- The Verilator build of the Small SF pipe bench took 1,549 s in a clean-clone run of
  `.ci/run` on a heavily loaded machine, against the 1,800 s limit of coverage builds,
  because one generated C++ function holds that bench's initial block.
- When one sweep takes several agents offline, an entry that covers more than one of
  them is back-invalidated whole instead of losing one agent at a time, because a
  back-invalidation of the offline sweep names a single agent. The online holders of
  that entry then lose their copies too and miss on their next access. Dirty data is
  written to memory as in any back-invalidation.
- Three memory-interface cases (a cancel in the cycle of a read beat of the same
  slot, a parked read parked again behind a second write, and two writes of one line
  waiting together in the write table) are reached only in the unit bench of
  `fb_mem_if`, because the tracker's order of transactions on a line keeps the top
  level from making them. `doc/verification.rst` lists them.
- After an uncorrectable tag error no agent can be taken offline until the slice is
  reset. The offline sweep works from entries, and the lost tag leaves the agent's
  lines of that set in no entry, so a commit that takes an agent offline is then
  rejected (STATUS REJECTED and REJECT_TAG_LOST). An offline operation that is
  already in flight when the tag is lost completes with STATUS OFFLINE_TAG_LOST, a
  fatal error log entry and the interrupt, and its agents stay snoopable with their
  evictions accepted until they are brought online again or the slice is reset.
  Such an agent must keep answering snoops and cannot be detached in that time.
  top_offline_tag_lost_in_flight shows a tag-lost broadcast reaching such an agent
  after the completion, and its EvictDirty being written.
- The overflow count of ERR_STATUS does not count every event of the REQ ingress and
  the tracker, because neither unit passes a count of further events. A second REQ
  credit overrun that arrives while the first waits behind a refused request replaces
  it, and the tracker reports an unexpected CompAck, read completion and write
  completion of one cycle as one event (interface notes, Errors in one cycle).
