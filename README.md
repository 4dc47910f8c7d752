# Wewak-RTR

Wewak-RTR is a 16-port SpaceWire-style wormhole packet router with an internal configuration
port, written in SystemVerilog for a radiation-tolerant onboard network chip. It targets one
400 MHz clock in ASAP7. It is our own design in the SpaceWire style and claims no compliance.
The repository also holds two companion blocks: a dual-network interface that connects a host to
two networks of these routers, and an EDAC controller for payload SRAM (see below).

The router is at release 1.0. Every feature of the requirements is in, `make pnr` passes layout
sign-off, and the known issues below hold no data corruption and no hang. One target is still
missed: TMR and parity add 24 % to the cell count against a limit of 20 %.

```
 codec rx 1..16 --> input port x17 --lookup--> routing table (RAM wrapper)
 command replies -->    |   <--------result-------'
                        | request (mask, priority)
                        v
                    allocator (age-ordered wait list, one grant per cycle)
                        | owner per output
                        v
                  crossbar 17x17 --> output port x17 --> codec tx 1..16
                                            '--> output 0 --> configuration port
 APB4 -------------------------------------------------------> configuration port
 time-codes 1..16 --> time-code distributor --> time-codes 1..16
 TMR flags, ECC and timeout events --> fault manager --> irq_o
```

## Features

- Wormhole switching: an input claims its output before the first character leaves, so a packet
  never stalls halfway for want of a port.
- Path addressing (headers 1 to 16, and 0 for the configuration port) with header deletion, and
  logical addressing (32 to 254) through a 224-entry table with port mask, delete and priority bits.
- Group adaptive routing: a logical packet takes any free, up port of its mask. Requests wait in an
  age-ordered list at two priority levels, with aging so low-priority requests are always served.
- Upset protection of all control state, each register by what an upset of it must never
  cause: triple-modular redundancy where one upset could lose, alter or duplicate a packet or
  change an owner, with per-replica disagreement counters, and one parity bit with a parity
  error counter on registers that are rewritten every cycle, can safely restart, or are read
  only to recover from another upset (the protection rule is in `doc/design.rst`).
- One register file behind APB4 and command packets (CRC-8 checked, replies routed as packets).
- Time-code distribution to every other up port.
- Spill on link loss, invalid destinations and timeouts.

## Dual-network interface

`wwk_dual_net` sends every host packet on two independent networks, A and B, and delivers each
packet to the host once and whole. The transmit side is cut-through, and the receive side is
store-and-forward, so the two networks never wait on each other. Its specification is the
section "Dual-network interface" of `doc/interface.rst`.

```
 host tx --> transmitter (tag, copy choice, fork, timeout) --> link out A --> network A
                                                           --> link out B --> network B
 network A --> receiver A (buffer) --.              .-- receiver B (buffer) <-- network B
                            at EOP   '-> twin filter <-'   at EOP
 committed packets --> host merge --> host rx
 APB4 --> registers, counters, interrupt --> irq_o
```

- A four-byte tag (destination, own address, 16-bit sequence number) in front of every copy.
- Copy choice per packet by enable, link state and service state, lockstep fork at one
  character a cycle, per-copy timeout that takes a stuck network out of service for one
  episode, and a quiet time after reset that keeps old tags from meeting the new sequence.
- A receive buffer per network in one single-port RAM macro, judged at EOP: bad and cut copies
  are rewound, twins dropped, first copies committed.
- A twin filter of 32 tags with parity, one check a cycle, ring insertion and aging.
- The router's TMR and parity protection of control state, and its register rules.

## Payload EDAC controller

`wwk_edac` owns a payload memory of 32-bit words in single-port RAM macros, one per bank, and
stores every word with seven check bits of a Hsiao SECDED code. It corrects a single-bit error
on every read, reports a double-bit error, and scrubs the memory in the background. Its
specification is the section "Payload EDAC controller" of `doc/interface.rst`.

```
 host req --> input stage (two entries, encode) --> issue (hazards, port schedule) --> banks
                 scrubber, write-back registers, init sweep ----------------^           |
 host rsp <-- response buffer <-- decode (syndrome, correction, merge of partial writes) <-'
 APB4 --> registers, counters, error log, injection, interrupt --> irq_o
```

- Full-word reads and writes at one a cycle on every bank, responses in request order 3 cycles
  after the request, backpressure absorbed by response slots reserved at issue.
- Partial writes as read-modify-write in a port cycle reserved at issue, with the held new
  bytes checked by their own code before the merge.
- Correction on every read, write-back of corrected words with cancellation by younger host
  writes, and a scrubber with its own period and a starvation bound.
- An init sweep after reset and on request, which drains the accesses in flight and empties the
  write-back registers first.
- A first-error log, counters, error injection on the first host write after arming, and an
  interrupt.
- The router's TMR and parity protection of control state, held write data kept encoded, and
  the register rules and APB4 front end of the other blocks.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file, file lists `rtl/wwk_router.f`, `rtl/wwk_dual_net.f` and `rtl/wwk_edac.f` and one per reduced build (`rtl/wwk_router_notmr.f` and so on); the generator of the SECDED check matrix in `rtl/gen` |
| dv/ | Python reference model, cocotb testbench, unit benches; `dv/dn` for the dual-network interface and its system test, `dv/edac` for the EDAC controller |
| formal/ | SymbiYosys proofs; Murphi protocol models of the dual-network interface and the EDAC pipeline in `formal/murphi` |
| doc/ | interface specification, design notes, design review, verification plan |
| syn/ | constraints, synthesis report, layout configuration (`syn/pnr`) |
| sw/ | register headers for software |
| tools/ | commands of the team's tools, see `tools/README.rst` |

## Running

```
make ci
```

This is what CI runs (`.ci/run`, which first installs the Python packages of
`dv/requirements.txt`). It runs, in order:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the router's four builds (default, no TMR, no time-codes, neither), the interface's two and the EDAC controller's two (default, no TMR), waivers in `rtl/lint.vlt`, and a Verible format check of every file of the `rtl/*.f` lists with the flags of `rtl/.verible-format` |
| `make elab` | the synthesis tool's elaboration check on the eight builds: no latch, loop, undriven or multiply driven net |
| `make test` | the router's top-level cocotb tests on the default build and on the builds without TMR and without time-codes, the allocator, routing-table and SECDED code benches, the model's own tests; the interface's tests with and without TMR and on a build with a two-entry filter, its model's tests and the system test through two routers; the EDAC controller's tests with and without TMR and its model's tests; and `make synth` for the cell and timing figures of the three blocks |
| `make coverage` | the top-level tests of the three blocks under Verilator, then 90 % of RTL lines and branches of each block, every exclusion with its reason, and every cover point of `dv/tb/wwk_cover.sv` (router), `dv/dn/tb/wwk_dn_cover.sv` (interface) and `dv/edac/tb/wwk_edac_cover.sv` (EDAC controller) |
| `make formal` | SymbiYosys proofs of the allocator at four ports, of the interface's twin filter at 2 to 4 entries, and of the EDAC controller at one and two banks of two words |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, 30 for each block, each applied to a copy of the RTL |

`make synth` synthesizes the default build and the build without TMR of each block against the
ASAP7 slow corner and writes `build/syn/report.txt`, `build/syn/report_dn.txt` and
`build/syn/report_edac.txt`. A missed budget fails the report unless it is listed in
`syn/known_misses.txt`, `syn/known_misses_dn.txt` or `syn/known_misses_edac.txt`, and every
listed miss stands in the known issues below.

`make model` runs the Murphi protocol models of the dual-network interface and of the EDAC
controller's access pipeline outside CI, in about 15 minutes (Debian package rumur, see
`formal/murphi/README.rst`).

`make pnr` runs outside CI, in about 30 minutes on 4 cores, most of it in the router's
gate-level runs. For each block, the router, the interface and the EDAC controller
(`PNR_BLOCKS` picks), it
synthesizes the default build, lays it out whole with the stock OpenROAD-flow-scripts flow at
both corners from one configuration, checks the flow's reports (every net routed, no DRC
violation, no negative setup, hold, recovery or removal slack), proves the routed netlist equal
to the RTL, and
runs a top-level test and a reset-from-X test on the synthesized netlist. See
`syn/pnr/README.rst`. The commands of the team's tools are kept in `tools/`, and
`tools/README.rst` says which tool runs each step.

## Measured results

| Figure | Target | Measured | Target that measures it |
|---|---|---|---|
| Header to first character, path address | 5 cycles | 5 | `make test` (test_perf) |
| Header to first character, logical address | 8 cycles | 8, also with scrubbing and table reads | `make test` (test_perf) |
| Permutation of 16 long packets | 1 character per port per cycle | 1.0000 on every port | `make test` (test_perf) |
| Four inputs on a four-port group | every port busy at least 95 % | 97.4 % to 97.8 % | `make test` (test_perf) |
| Time-code fan-out | within 4 cycles | 2 cycles | `make test` (test_timecode_latency) |
| Standard cells, default build, macro excluded | under 35,000 | 24,099 | `make test` (synthesis) |
| TMR build over the plain build | at most 1.20 | 1.244 (plain 19,371), missed | `make test` (synthesis) |
| Setup slack at 2.5 ns, slow corner, before layout | not negative | +32.4 ps (plain build +169.2 ps) | `make test` (synthesis) |
| Flops per TMR bit | 3 | 3.000 over 645 bits, and 280 parity bits | `make test` (synthesis) |
| Paths from an input pin to an output pin | none | none | `make test` (synthesis) |
| RTL line and branch coverage | 90 % | 96.2 % lines, 96.4 % branches, 19 of 19 cover points | `make coverage` |
| Mutants caught | 30, at most 2 waived | 30 of 30, none waived (10 rows whose lines are gone were replaced by later draws) | `make mutants` |
| Allocator proofs at four ports | no output with two owners, grant within a stated bound | ownership, order, progress and aging proved unbounded, order and progress from wait-list and selection lemmas proved in tasks of their own; grant within 22 cycles for high-priority and 46 for low-priority requests, plus 2 per link fall, proved unbounded from those properties (owners releasing within 2 cycles, at most 3 link falls, a port of the mask up and enabled throughout), and within 30 and 66 cycles for owners releasing within 4 cycles; every task took at most 96 s of its 290 s limit in four runs at load averages from 5.7 to 18.1, `order` and `progress` 1 to 5 s and 4 to 9 s, the longest task `gap4` 34 to 96 s | `make formal` |
| Worst setup slack after layout, slow (WC) and fast (BC) corner | not negative | +489.5 ps, +1,083.4 ps | `make pnr` |
| Worst hold slack after layout, WC and BC | not negative | +57.7 ps, +14.5 ps | `make pnr` |
| Worst recovery and removal slack of `rst_ni` after layout, WC | not negative | +936.7 ps, +102.1 ps | `make pnr` |
| Worst recovery and removal slack of `rst_ni` after layout, BC | not negative | +1,278.1 ps, +49.4 ps | `make pnr` |
| Router DRC violations, unrouted nets | 0 | 0, 0 of 28,998 | `make pnr` |
| Cells after layout, fill excluded | | 29,760 (1,207 taps), 4,293 um2, core 8,597 um2 at 50 % | `make pnr` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr` |
| Synthesized netlist: `test_path`, and control outputs known after reset from X | pass | pass | `make pnr` |

Dual-network interface:

| Figure | Target | Measured | Target that measures it |
|---|---|---|---|
| Host header on both networks, links idle | within 3 cycles | 2 cycles | `make test` (test_tx) |
| Committed packet's first character at the host, host idle | within 4 cycles of the EOP | 4 cycles | `make test` (test_rx, test_perf) |
| Characters a cycle within a packet: host transmit, both networks, host receive | 1 | 1 on each, no stall inside a copy of 2,053 characters | `make test` (test_tx, test_perf, test_rx) |
| Per-packet overhead | stated | host transmit +3 cycles, host receive +2 cycles (4 tag bytes and EOP) | `make test` (test_perf) |
| Every packet exactly once through two routers while links drop | pass | pass, 240 packets and about 16 drops a link | `make test` (test_system) |
| Standard cells, default build, macros excluded | | 11,350 (2 RAM macros) | `make test` (synthesis) |
| TMR build over the plain build | the router's 1.20 | 1.331 (plain 8,529), missed | `make test` (synthesis) |
| Setup slack at 2.5 ns, slow corner, before layout | not negative | +403.2 ps (plain build +383.6 ps) | `make test` (synthesis) |
| RTL line and branch coverage | 90 % | 100 % of 140 lines and 188 branches after 19 excluded points, 57 of 57 cover points | `make coverage` |
| Twin filter proofs at 2, 3 and 4 entries, with and without TMR | no tag committed twice while its entry lives, a hit frees exactly its entry, one verdict per check, twins meeting get one commit and one drop, insertions and aging steps meeting a check as specified | all proved unbounded, each task 2 to 39 s of its 290 s limit; 13 deliberate bugs all caught | `make formal` |
| Worst setup slack after layout, WC and BC | not negative | +735.9 ps, +1,194.1 ps | `make pnr` |
| Worst hold slack after layout, WC and BC | not negative | +63.2 ps, +15.5 ps (into a RAM macro) | `make pnr` |
| Worst recovery and removal slack of `rst_ni` after layout, WC | not negative | +1,041.5 ps, +108.7 ps | `make pnr` |
| Worst recovery and removal slack of `rst_ni` after layout, BC | not negative | +1,342.9 ps, +53.8 ps | `make pnr` |
| Router DRC violations, unrouted nets | 0 | 0, 0 of 12,943 | `make pnr` |
| Cells after layout, fill excluded | | 14,147 (1,441 taps), 2,668 um2, core 5,533 um2 at 48 % | `make pnr` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr` |
| Synthesized netlist: a receive-side test against the model, and control outputs known after reset from X | pass | pass | `make pnr` |
| Mutants caught | 30, at most 2 waived | 30 of 30, none waived (one row that did not build was replaced by a new draw) | `make mutants` |
| Protocol models | no error, every variant fails as expected | 3 models and 19 variants as expected | `make model` |

Payload EDAC controller (default build: two banks of 2,048 words, ScrubStarve 64):

| Figure | Target | Measured | Target that measures it |
|---|---|---|---|
| Full-word reads and writes, response port ready, scrubber off | one a cycle on every bank and across banks | one a cycle, every read answered in 3 cycles | `make test` (test_perf) |
| Read response, no partial write in flight to its bank | 3 cycles | 3 cycles (taken at edge n+3) | `make test` (test_perf) |
| Partial writes to different words | at least one every two cycles | one every two cycles in one bank, two every three alternating between banks | `make test` (test_perf) |
| Wait of the oldest request | at most 4 cycles (specification) | response at n+6 behind starving scrub reads, n+7 behind starving write-backs | `make test` (test_perf) |
| Write-back and scrub read under full-rate partial writes | ScrubStarve + 3 and + 4 cycles (specification) | 65 cycles, 65 to 67 cycles | `make test` (test_perf) |
| Init sweep after reset | first request at edge r + BankWords (specification) | r + 2,048 | `make test` (test_perf) |
| Standard cells, default build, macros excluded | | 5,607 (2 RAM macros) | `make test` (synthesis) |
| TMR build over the plain build | the router's 1.20 | 1.263 (plain 4,441), missed | `make test` (synthesis) |
| Setup slack at 2.5 ns, slow corner, before layout | not negative | +195.0 ps (plain build +315.4 ps) | `make test` (synthesis) |
| Flops per TMR bit | 3 | 3.000 over 148 bits, and 39 parity bits | `make test` (synthesis) |
| Paths from an input pin to an output pin | none | none | `make test` (synthesis) |
| RTL line and branch coverage | 90 % | 100 % of 102 lines and 122 branches after 10 excluded points, 39 of 39 cover points | `make coverage` |
| Proofs at one and two banks of two words | a read returns the last write or an error, no write-back over a younger write, one response per request in order, the starvation bounds | order, write-back freshness and both starvation bounds proved unbounded, the code proved unbounded at full width; the data against a shadow memory to depth 10 (one bank) and 9 (two banks) with 4 data bits; every task at most 19 s of its 290 s limit; 10 deliberate bugs all caught | `make formal` |
| Worst setup slack after layout, WC and BC | not negative | +925.6 ps, +1,291.6 ps | `make pnr` |
| Worst hold slack after layout, WC and BC | not negative | +58.5 ps, +20.3 ps | `make pnr` |
| Worst recovery and removal slack of `rst_ni` after layout, WC | not negative | +1,331.6 ps, +118.8 ps | `make pnr` |
| Worst recovery and removal slack of `rst_ni` after layout, BC | not negative | +1,475.1 ps, +55.3 ps | `make pnr` |
| Router DRC violations, unrouted nets | 0 | 0, 0 of 7,154 | `make pnr` |
| Cells after layout, fill excluded | | 9,743 (2,791 taps), 7,857 um2 with the macros, core 16,999 um2 at 46 % | `make pnr` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr` |
| Synthesized netlist: random traffic with injected errors against the model, and control outputs known after reset from X | pass | pass, 2 of 2 | `make pnr` |
| Mutants caught | 30, at most 2 waived | 29 of 30 killed, 1 waived (M94, the response buffer's slot index run backwards, which the ports cannot tell) | `make mutants` |
| Protocol model of the access pipeline | no error, every variant fails as expected | 7 runs without error and 8 variants that fail as expected, the longest run 134 s | `make model` |

The synthesis slack is the synthesis tool's figure with an ideal clock and estimated wires.
The layout figures were measured on the present RTL, with the clock uncertainty, input driving
cells and output loads of the constraints. See `syn/pnr/README.rst`.

## Known issues

- TMR and parity add 24 % to the router's cell count against the 20 % limit (`make synth`:
  24,099 against 19,371 cells, 1.244). Two attempts were made after release 1.0. The first
  protects each register by what an upset of it must never cause: the replica pairs are joined
  over the block and the odd replica is named once, and the held header and the scrub period
  carry parity instead of replicas (1.27 to 1.24). The second, measured but not merged,
  reached 1.226 and then left the build without TMR with negative setup slack. About 850 more
  cells would have to go. See the TMR cost section of `syn/README.rst`.
- The synthesis report's cost checks of the TMR wrapper are missed: 7 of the 645 votes are
  built from gates shared with the flags instead of one majority cell, and the flag cells of
  the block (1,688) exceed two XOR a bit and two OR trees (1,678), the candidate register of
  the allocator's select stage alone taking 55 cells for 17 bits (`syn/known_misses.txt`).
- Two upsets can lose a packet: a slot-mask upset that makes an input issue its request again,
  after an upset of the same input's held header. The packet is then discarded through its end
  marker and both upsets are counted in PARITY_ERRORS (`test_upset`, `test_retry_failed_header`).
- Upsets of different replicas in one cycle, outside the single-upset assumption, are counted
  in the one DISAGREE counter that the joined pair signals name, which need not be the replica
  that was upset (`doc/interface.rst`).
- An upset of SCRUB_PERIOD sets it back to its reset value, so a value that software wrote is
  lost and reads back as 1024 until it is written again. A logical lookup whose held header
  failed waits until the input's previous packet has left.
- The formal grant bound is proved on an abstraction of the allocator that is limited by the
  properties proved on the RTL, with owners releasing an output within 2 or 4 cycles. Longer
  holds are not covered by the proof. Simulation checks the bound in `test_low_priority_bound`
  and in the allocator bench's `test_grant_bound_fair`.
- The formal task `gap4` is now the longest and the one that grows most with load: 34 to 37 s
  up to a load average of 10.5, and 65 s and 96 s in two runs with eight busy loops added, at
  load averages of 11.8 to 18.1 and 11.6 to 12.8. `count4` took up to 54 s and `gap` up to 44 s
  in the same runs. These tasks were not changed (`make formal`).
- The first mutant draw picked `stuck_at_1` for 18 of its 30 rows, because the operator seed
  started with a prefix shared by every line. Those rows were kept as drawn. Later draws spread
  over the operators (`dv/mutants/README.rst`).

Dual-network interface:

- TMR and parity add 33 % to the interface's cell count (`make synth`: 11,350 against 8,529
  cells, 1.331) against the router's 20 %, which it aims at. No attempt to cut the cost has been
  made yet. The receivers (107 TMR bits each) and the disagreement counters of the registers
  carry most of it (`doc/design.rst`, `syn/known_misses_dn.txt`). The twin filter's aging count
  and the registers' aging-tick count are now voted, so that an upset of either can no longer
  free aged entries early (review rows DN-21 and DN-22). Synthesis builds the votes of the
  filter's aging count from gates shared with its flags (five to eight of its eight bits in our
  runs), and the flag cells exceed their budget by 44 (910 against 866).
- The twin filter proofs are at 2 to 4 entries with 4-bit tags and AgeMax 3, and without upsets,
  so no parity-failure path of the filter is proved. The same properties run at full size in
  every simulation of the interface, except after a deliberate flip inside the filter, where the
  checker keeps only its grant and verdict checks (`formal/README.rst`).
- The interface's gate-level runs cover the receive side and the registers only. The netlist
  holds the default configuration, whose quiet time (783,360 cycles) and aging period (261,120
  cycles) are far too long for gate level, so transmit and aging are left to the equivalence
  check and the RTL tests (`syn/pnr/README.rst`).
- The sequence wrap at the three-period limit is tested with a remote tag reused after its old
  copy's longest transit, not with 65,536 packets inside three aging periods, which the test
  build cannot send (`formal/murphi/README.rst`). The two-entry filter build runs on the
  simulator only.
- An upset of a filter entry is counted only when the entry is hit, so an entry that is never
  hit again ages out uncounted, as the specification states.
- The fast-corner hold slack into the receive buffers' RAM macros is small (+13.7 ps), as into
  the router's (`make pnr`).
- The interface delivers every packet once only while the networks keep the integrator rules
  of the specification (skew and transit, three aging periods against 65,536 packets, the same
  AgeMax and AgeTickCycles everywhere). The system test keeps them and checks that it did.

Payload EDAC controller:

- TMR and parity add 26 % to the controller's cell count (`make synth`: 5,607 against 4,441
  cells, 1.263) against the router's 20 %, which it aims at. Two attempts were made. The first
  holds addresses only as wide as the memory, the merge register's word index only, and CTRL and
  SCRUB_PERIOD under parity with reload (1.305 to 1.256). The second shares one adder among the
  DISAGREE counters and selects the write-back word early; the shared register pieces then left
  1.263. The plain build moves by up to about 130 cells between runs of nearly the same RTL.
  About 250 more cells would have to go, mostly the DISAGREE counters and the voted input, stage
  and write-back registers of the issue stage (`syn/known_misses_edac.txt`). Synthesis also
  builds the pair trees of the block a few cells over the flag budget (380 against 376).
- The data properties are proved only to depth 10 on one bank and 9 on two banks, with 4 data
  bits, which covers about five requests after reset and the init sweep. Registers, counters,
  the log, injection and upsets are not in the proofs (`formal/README.rst`).
- The all-zero raw word decodes as uncorrectable, but it lies two bits from 14 codewords, the
  init word among them, so one more flipped bit in it can read as a corrected single error (28
  of its 39 neighbours). No inverted subset gives both raw words that margin (`doc/design.rst`).
- An upset of CTRL or SCRUB_PERIOD sets it back to its reset value, so a value that software
  wrote is lost until it is written again.
- Mutant M94 is waived without a proof: it runs the response buffer's slot index backwards,
  which the ports cannot tell with four entries (`dv/mutants/mutants.tsv`).
- The testbench model does not predict when the scrubber reads, so tests that flip stored bits
  keep the scrubber off or report the reads they see. The builds with one and four banks run by
  hand, not in CI, and the gate-level runs never finish a scrub sweep.
- The protocol model of the access pipeline has one bank of two words with one-bit bytes, and
  its runs each leave some features out to stay within five minutes (`formal/murphi/README.rst`).
