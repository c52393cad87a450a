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
- Two snoop-filter pipes (even and odd sets), each P0 to P5 with SECDED on every
  entry, pseudo-LRU victims that prefer unique lines, back-invalidation of victims
  and a read-modify-write bypass between back-to-back operations on one set.
- Speculative memory reads issued at admission and cancelled when the data is
  found on chip, and a 128-entry write table that orders reads behind writes.
- Far atomics, exclusive monitors and a migratory-sharing detector.
- Way disable and enable, agent offline and online, and retuning of the migratory
  detector and class reservations while traffic runs, through an APB4 register block
  (`doc/registers.rst`, C header `include/fb_home_slice_regs.h`).

The agent protocol, the ports, the microarchitecture, the test plan and the review
table are in `doc/` (`doc/index.rst` lists them). The tools, their versions and the
commands that call them are described in `tools/README.rst`.

## Build and test

Each target writes only under `build/`. The test command is `make test`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `lint/verilator.vlt` |
| `make elab` | synthesis reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make test` (`ONLY=regex` narrows it) | every unit test in `dv/unit/*/` and every top-level test in `dv/tests/top_tests.txt`, in the simulator, in parallel |
| `make test-verilator` | the same tests built with Verilator |
| `make coverage` | the tests in Verilator with line coverage, merged and reported per file against 90% |
| `make formal` | SymbiYosys proofs of the units in `formal/`, and the same properties as concurrent assertions in the simulator |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.md`, for the units in `dv/mutants/enabled.txt` |
| `make synth`, `make synth-unit UNIT=name` | synthesis at the ASAP7 slow corner, 2.6 ns, with a timing summary |
| `make model` | the two Murphi models of the protocol and the SF pipe (outside CI) |
| `make pnr`, `make pnr-unit UNIT=name` | layout of each unit at both ASAP7 corners, equivalence of each routed netlist to its RTL, and `make gate-test` (outside CI) |
| `make gate-test` | `top_rs_basic` on the netlist of `make synth`, started from X, with every control output checked after reset |

Layout is done unit by unit, because the whole slice synthesizes to more than
480,000 cells in `make synth`, far more than the 40,000 up to which a block is laid
out whole. The runs are described in `doc/timing.rst`.

CI runs `bash .ci/run`, which checks its tools, installs what is missing and runs
`make lint`, `elab`, `formal`, `mutants`, `coverage` and then `make test`, which ends
with one line `N passed, N failed`. A test, a mutant row or a coverage shortfall
listed in `dv/tests/known_issues.txt` still runs, and is reported on its own line
without failing its target.

## Measured results

Figures from the simulator runs of `make test` (seed 1, Large build), and from
`make model` and `make synth`.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Unloaded latency, REQ at the port to first SNP or AR at the port | at most 8 cycles | 8 cycles to SNP, 3 to AR | `make test` (top_latency) |
| Streaming read misses, 64 agents, 120-cycle memory | at least 0.45 lines per cycle | 0.494 | `make test` (top_stream) |
| Disabling one of 16 ways under random traffic | within 6,000 cycles at 70% of undisturbed throughput | 1,776 cycles at 97.5% | `make test` (top_way_disable) |
| Lock handoff among 8 agents, detector on | at least 30% fewer messages per handoff | 50.0% fewer | `make test` (top_mig_lock_handoff) |
| Read-mostly workload, detector on | at most 2% more messages | 0.04% fewer | `make test` (top_mig_read_mostly) |
| Protocol model, 3 agents, 2 lines, 1-way SF | no error | 1,771,198 states, no error | `make model` |
| SF pipe model | no error | 3,272,267 states, no error | `make model` |
| Whole slice at 2.6 ns, ASAP7 slow corner (synthesis estimate) | no negative slack | Large +14 ps, Small +5 ps | `make synth` |
| Line and branch coverage of the RTL | 90% each | 98.1% lines, 96.5% branches | `make coverage` |
| Mutants | every row killed, at most two waived | 27 killed, 2 waived as equivalent, 1 listed as a known issue | `make mutants` |

The way-disable figure was taken with background traffic of about 0.29 grants per
cycle, which does not saturate the slice. The Small build streams at 0.309 lines
per cycle in top_stream; the streaming target is stated for 64 agents.

## Known issues

Failing tests, surviving mutants and coverage shortfalls are listed one a line,
with their reason, in `dv/tests/known_issues.txt`. Beyond that list:

- In layout (`make pnr`), `fb_sf_pipe` misses after two attempts. Its clock tree
  is 15 levels deep, and the second run misses setup at WC by 390.8 ps on the
  unregistered path from `peer_bi_valid_i` to `sweep_result_complete_o`, and hold
  at BC by 4.3 ps. `fb_databuf` also misses after two attempts: the first run
  missed setup at WC by 10.8 ps at a macro address pin, and the second met timing
  but ended with two router DRC violations. See `doc/timing.rst`.
- Synthesized alone, `fb_sf_pipe` misses 2.6 ns by 200 ps (P4 victim select to the
  back-invalidation request) and `fb_tracker` by about 385 ps (admission compare to
  the speculative read request). Both meet inside the whole-slice run; see
  `doc/timing.rst`.
- ECC_CORRECTED counts one per pipe operation that corrected any way, not one per
  corrected way.
- An offline sweep that finds several offline agents in one entry invalidates the
  entry with one back-invalidation instead of removing one agent at a time.
- The offline sweep cannot see lines whose tags were lost to an uncorrectable tag
  error, so an agent taken offline after such an error may still hold a line.
- `make model` runs the message model cut down to four requests per run; it took
  289 s of its 300 s limit on a loaded machine.
- The test plan's cover points are counted by the tests, not yet written as cover
  properties or covergroups.
- The sweep's hold on a busy line's next request is built, but no test has made
  it fire yet: in the seeds run, the contended line of top_way_disable was never
  in the way being drained.
- Found by reasoning and not tested: a request held for a sweep waits until the
  sweep passes its set again, so a sweep that ends before coming back would leave
  it waiting; and a credit grant outstanding to an agent that then goes offline
  keeps its tracker reservation.
- The snoop unit and the memory interface pass one error a cycle to the error
  log, so a second error in the same cycle is not logged.
- In Verilator with every initial value set to one (not the setting `make test`
  or `make coverage` uses), an assertion of the tracker's compare block fails at
  time zero.
