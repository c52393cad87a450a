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
 RSP out <-----------------------'   |  ^            |
                                     v  |            v
 SNP out <------------------------ fb_snoop <---- fb_backinv (victims, sweeps)
 RSP in  ------------------------------'
 DAT in  --> fb_databuf <--> fb_atomic
 DAT out <--     '---------> fb_mem_if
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

The agent protocol, the ports, the microarchitecture, the test plan and the review
table are in `doc/` (`doc/index.rst` lists them). The tools, their versions and the
commands that call them are described in `tools/README.rst`.

## Status

Release 1.0 holds every unit, request type and reconfiguration of the first
requirements in both builds. Cache stashing, the first item of the later work, has
been added since, with its specification, the message model, the RTL in every unit
that the architecture notes name, and top-level tests written from the
specification. Every test passes. No known data loss, corruption or hang is open,
apart from the memory read error case under Known issues, in which bytes whose old
value could not be read are written with the value of the failed read.

The units are laid out under a unit-border clock that follows the clock latency of
each unit's own registers (`doc/timing.rst`, Unit-border clock). Before stashing,
every unit of both builds met every layout check. With stashing, one `make pnr` per
build over all nine units, from one commit, met every check in eight units of each
build. `fb_sf_pipe` misses setup at the slow corner in both builds, because the
stash rows deepen its P4 decision, and the Known issues below give the figures.

## Build and test

Each target writes only under `build/`. The test command is `make test`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `lint/verilator.vlt` |
| `make elab` | synthesis reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make test` (`ONLY=regex` narrows it) | every unit test in `dv/unit/*/` and every top-level test in `dv/tests/top_tests.txt`, in the simulator, in parallel |
| `make test-verilator` | the same tests built with Verilator |
| `make coverage` | the tests in Verilator with line, branch and cover-point coverage, merged and reported per file against 90%, and every cover point of the test plan |
| `make formal` | SymbiYosys proofs of the units in `formal/`, and the same properties as concurrent assertions in the simulator |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.md`, for the units in `dv/mutants/enabled.txt` (`MUTANTS_RECORD=1` writes each verdict into the table) |
| `make synth`, `make synth-unit UNIT=name`, `make synth-units` | synthesis at the ASAP7 slow corner, 2.6 ns, with a timing summary, of the whole slice, one unit or all nine units (`SYNTH_BUILD=small` for the Small build); a unit run also fails on a path from an input to an output |
| `make model` | the two Murphi models of the protocol and the SF pipe (outside CI) |
| `make model-bites` | copies of the message model, each with one rule taken out by a script in `model/bites` (deliberate test bugs), every one of which must fail (outside CI) |
| `make pnr`, `make pnr-unit UNIT=name` | layout of each unit at both ASAP7 corners, with setup, hold, recovery and removal, equivalence of each routed netlist to its RTL, and `make gate-test` (`SYNTH_BUILD=small` for the Small build, outside CI) |
| `make gate-test` | `top_rs_basic` (Large) or `top_latency_small` (`SYNTH_BUILD=small`) on the netlist of `make synth`, started from X, with every control output checked after reset (`GATE_TEST=name` picks another test of the build) |

Layout is done unit by unit, because the whole slice synthesizes to more than
480,000 cells in `make synth`, far more than the 40,000 up to which a block is laid
out whole. The runs are described in `doc/timing.rst`.

CI runs `bash .ci/run`, which checks its tools, installs what is missing and runs
`make lint`, `elab`, `formal`, `mutants`, `coverage` and then `make test`, which ends
with one line `N passed, N failed`. A test, a mutant row or a coverage shortfall
listed in `dv/tests/known_issues.txt` still runs, and is reported on its own line
without failing its target.

## Measured results

Figures from the sources with stashing: `make test` in the simulator (seed 1, Large
build unless named) on commit `b99441b`, `make coverage` on the same commit, `make
mutants`, `make model`, and `make synth`, `make synth-units`, `make pnr` and `make
gate-test` on commit `5d42be6`, whose RTL differs from the later commits only as the Known issues say.
`doc/timing.rst` gives the synthesis and layout figures of every unit, and
`doc/verification.rst` the test and coverage results.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Unloaded latency, REQ at the port to first SNP or AR at the port | at most 8 cycles | 8 cycles to SNP, 4 to AR (both builds) | `make test` (top_latency, top_latency_small) |
| Streaming read misses, 64 agents, 120-cycle memory | at least 0.45 lines per cycle | 0.491 | `make test` (top_stream) |
| Disabling one of 16 ways, saturating random traffic from 64 agents, way valid in 1,280 of 2,048 sets | within 6,000 cycles at 70% of undisturbed throughput | 2,472 cycles at 77.9% | `make test` (top_way_drain_load) |
| The same with the other 15 ways at the occupancy of full private caches (512 full sets) | within 6,000 cycles at 70% of undisturbed throughput | 3,864 cycles at 76.4%, 764 entries moved and 516 back-invalidated | `make test` (top_way_drain_full) |
| Disabling one of 16 ways, light random traffic | within 6,000 cycles at 70% of undisturbed throughput | 1,800 cycles at 95.6% | `make test` (top_way_disable) |
| Lock handoff among 8 agents, detector on | at least 30% fewer messages per handoff | 50.0% fewer (both builds) | `make test` (top_mig_lock_handoff, top_mig_lock_handoff_small) |
| Read-mostly workload, detector on | at most 2% more messages | 0.04% fewer | `make test` (top_mig_read_mostly) |
| Tests | every test passes | 215 passed, 0 failed, none listed as known | `make test` |
| Protocol model, 3 agents, 2 lines, 1-way SF, one stash per run | no error | 523,431 states in 63 s, no error | `make model` |
| Protocol model copies without a stash rule (offer before the other answers, drop after the offline commit, E grant recorded as a sharer) | each fails | each failed | `make model-bites` |
| SF pipe model, P0 to P7 with PA, at most 2 open transactions, with a way drain by sweep | no error | 1,083,017 states in 55 s, no error | `make model` |
| Whole slice at 2.6 ns, ASAP7 slow corner (synthesis estimate) | no negative slack | Large +60 ps (599,618 cells), Small +119 ps (308,825 cells) | `make synth` |
| Each unit alone at 2.6 ns under budgets that add up across every border (synthesis estimate) | no negative slack, no path through a unit without a register | every unit met in both builds, from +1 ps (`fb_snoop` Small) to +181 ps (`fb_backinv` Small), no such path | `make synth-units` |
| Each unit laid out at 2.6 ns, WC and BC corners, both builds | every net routed, no DRC, no negative setup, hold, recovery or removal slack, netlist equal to RTL | 8 of 9 units met every check in each build. `fb_sf_pipe` missed setup at WC by 71.7 ps (Large) and 38.9 ps (Small), with every other check met | `make pnr` |
| Whole-slice netlist in the simulator | one top-level test passes, every control output known after reset from X | top_rs_basic passes on the Large netlist and top_latency_small on the Small netlist, every listed control output known in every cycle after reset | `make gate-test` |
| Line and branch coverage of the RTL, and the test plan's cover points | 90% each, every cover point hit | 98.9% lines, 97.9% branches, 66 of 66 cover points, 215 tests merged | `make coverage` |
| Formal proofs, and the same properties in the simulator | every proof passes | every proof and both builds' property wrappers passed | `make formal` |
| Mutants | every row killed, at most two waived | 48 rows: 46 killed, 2 waived as equivalent (M24, M30); the six rows drawn over the stash lines (M50 to M55) are all killed | `make mutants` |

Stashing figures (no targets), `make test` (top_stash_stream), one I/O agent stashing
to eight targets:

| Stream | Lines per cycle | First reads of the targets that hit | Tracker cycles per accepted stash |
|---|---|---|---|
| 400 write stashes | 0.298 | 100.0% | 161 |
| 200 StashOnceShared misses | 0.476 | 83.0% | 173 |

## Known issues

Failing tests, surviving mutant rows and coverage shortfalls are listed one a line,
with their reason, in `dv/tests/known_issues.txt`. Beyond that list:

- In `make pnr` on commit `5d42be6`, the first layout with stashing, `fb_sf_pipe`
  misses setup at WC by 71.7 ps in the Large build (at `result_o[21]`) and by 38.9 ps
  in the Small build (at `result_o[23]`), on paths from the P4 registers through the
  decision rows, which the stash rows made deeper. Every other check of the unit is
  met, and every other unit of both builds meets every check. Before stashing the
  same unit met every check in both builds (+46.6 ps and +43.3 ps at WC on
  `f19e5b3`). One attempt at a shorter path (the stash case decided at P3 and the
  stash rows selected by one final multiplexer) met setup at WC by 60.5 ps in a
  Small layout but missed hold at BC by 6.4 ps on a macro write-data pin, was not
  laid out in the Large build, and is not in these sources (`doc/timing.rst`, Open
  issues).
- `fb_tracker` was laid out from `5d42be6`. Its later change moves a register that
  only an assertion reads into the assertion section. Synthesis of the later sources
  gives 183,340 cells against 183,245 with the same 19,749 registers, and the routed
  netlist of `5d42be6` was not compared with the later RTL.
- A stash whose lookup is already in the pipe when an older operation victimizes its
  line comes back as a stale pass and looks up again, like any lookup. If that stale
  pass missed, it has already sent its offer. An accept of that offer is answered
  with DAT_COMP_DATA in state I and the target's CompAck, and the stash may then
  offer the line a second time, so PERF18 counts two offers for one stash. The
  target holds nothing after the first grant, and no line value is affected. The
  protocol notes do not describe this grant of I.
- By reading the tracker, not by a test: a plain WriteUniquePtl that hits an entry
  with a possibly dirty owner whose snoop brings no data, and whose old-line memory
  read returns an error, writes the whole merged line, so the bytes it did not write
  take the value of the failed read.
- The message model leaves out WriteUniquePtl stashes, the stash enable mask, SA and
  tag-lost drops, monitors, migratory fields, read errors and coarse entries, and
  runs with one stash per run (protocol notes, Model checking). No random test
  changes stash enable bits, takes a target offline or injects errors while stashes
  run; the directed stash tests cover those cases.
- The four targets of the requirements are measured by their own tests, which send
  no stashes. Stashing in their traffic mix has not been measured.
- The admitted request's valid (`admit_valid_i` of `fb_sf_pipe`) is the one input of
  the P0 choice that neither leaves a register of its driving unit nor is captured at
  the pipe's border. It keeps the default budget of 55 percent and selects only at the
  end of the choice (`doc/timing.rst`, Open issues).
- The offer that `fb_snoop` answers itself as a decline, when its target has become
  unsnoopable, is reached only in the `fb_snoop` unit bench. No sequence at the
  slice ports reaches it, because every online agent is snoopable.

- Layout is done unit by unit, so the wires between units are timed only against the
  10 percent margin that the unit budgets leave on every border. The whole-slice
  synthesis netlist of `make synth` on `5d42be6`, timed with ideal clocks and no
  repair, is 280 ps short (Large) inside `fb_atomic` (the ALU operand size to the
  result flit) and 165 ps short (Small) inside `fb_mem_if`, while the synthesis
  estimate meets by 60 ps and 119 ps (`doc/timing.rst`, Open issues). The unit
  layouts time these paths after repair.
- A lookup that finds every candidate way busy replays on a timer or a
  back-invalidation release for as long as its set stays busy, so it takes pipe slots
  and PERF13 counts each replay (architecture notes, SF pipe).
- Two cover points of the sweep hold (`cover_sweep_hold_end` and
  `cover_sweep_flag_end`, a hold or a flag still standing when the sweep ends) are
  reached only by the tracker unit bench. The slice cannot make them, because the
  sweep ends only after every set has come back complete, and the last operation on
  a set clears its flags and holds.
- The two mutant waivers (M24, M30) rest on reading the RTL and are not proved by an
  equivalence run. M24 had no such run, and the run of M30 did not finish within
  15 minutes.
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
