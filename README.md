# Wewak-RTR

Wewak-RTR is a 16-port SpaceWire-style wormhole packet router with an internal configuration
port, written in SystemVerilog for a radiation-tolerant onboard network chip. It targets one
400 MHz clock in ASAP7. It is our own design in the SpaceWire style and claims no compliance.
The repository also holds the first companion block, a dual-network interface that connects a
host to two networks of these routers (see below).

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

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file, file lists `rtl/wwk_router.f` and `rtl/wwk_dual_net.f` and one per reduced build (`rtl/wwk_router_notmr.f` and so on) |
| dv/ | Python reference model, cocotb testbench, unit benches; `dv/dn` for the dual-network interface and its system test |
| formal/ | SymbiYosys proofs; Murphi protocol models of the dual-network interface in `formal/murphi` |
| doc/ | interface specification, design notes, design review, verification plan |
| syn/ | constraints, synthesis report, layout configuration (`syn/pnr`) |
| sw/ | register header for software |
| tools/ | commands of the team's tools, see `tools/README.rst` |

## Running

```
make ci
```

This is what CI runs (`.ci/run`, which first installs the Python packages of
`dv/requirements.txt`). It runs, in order:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the router's four builds (default, no TMR, no time-codes, neither) and the interface's two (default, no TMR), waivers in `rtl/lint.vlt`, and a Verible format check of every file of the `rtl/*.f` lists with the flags of `rtl/.verible-format` |
| `make elab` | the synthesis tool's elaboration check on the six builds: no latch, loop, undriven or multiply driven net |
| `make test` | the router's top-level cocotb tests on the default build and on the builds without TMR and without time-codes, the allocator and routing-table benches, the model's own tests; the interface's tests with and without TMR and on a build with a two-entry filter, its model's tests and the system test through two routers; and `make synth` for the cell and timing figures of both blocks |
| `make coverage` | the top-level tests of both blocks under Verilator, then 90 % of RTL lines and branches of each block, every exclusion with its reason, and every cover point of `dv/tb/wwk_cover.sv` (router) and `dv/dn/tb/wwk_dn_cover.sv` (interface) |
| `make formal` | SymbiYosys proofs of the allocator at four ports and of the interface's twin filter at 2 to 4 entries |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, 30 for each block, each applied to a copy of the RTL |

`make synth` synthesizes the default build and the build without TMR of each block against the
ASAP7 slow corner and writes `build/syn/report.txt` and `build/syn/report_dn.txt`. A missed
budget fails the report unless it is listed in `syn/known_misses.txt` or
`syn/known_misses_dn.txt`, and every listed miss stands in the known issues below.

`make model` runs the Murphi protocol models of the dual-network interface outside CI, in about
7 minutes (Debian package rumur, see `formal/murphi/README.rst`).

`make pnr` runs outside CI, in about 25 minutes on 4 cores, most of it in the router's
gate-level runs. For each block, the router and then the interface (`PNR_BLOCKS` picks one), it
synthesizes the default build, lays it out whole with the stock OpenROAD-flow-scripts flow at
both corners from one configuration, checks the flow's reports (every net routed, no DRC
violation, no negative setup or hold slack), proves the routed netlist equal to the RTL, and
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
| Standard cells, default build, macro excluded | under 35,000 | 24,042 | `make test` (synthesis) |
| TMR build over the plain build | at most 1.20 | 1.243 (plain 19,346), missed | `make test` (synthesis) |
| Setup slack at 2.5 ns, slow corner, before layout | not negative | +95.1 ps (plain build +87.8 ps) | `make test` (synthesis) |
| Flops per TMR bit | 3 | 3.000 over 645 bits, and 280 parity bits | `make test` (synthesis) |
| Paths from an input pin to an output pin | none | none | `make test` (synthesis) |
| RTL line and branch coverage | 90 % | 96.2 % lines, 96.4 % branches, 19 of 19 cover points | `make coverage` |
| Mutants caught | 30, at most 2 waived | 30 of 30, none waived (10 rows whose lines are gone were replaced by later draws) | `make mutants` |
| Allocator proofs at four ports | no output with two owners, grant within a stated bound | ownership, order, progress and aging proved unbounded; grant within 22 cycles for high-priority and 46 for low-priority requests, plus 2 per link fall, proved unbounded from those properties (owners releasing within 2 cycles, at most 3 link falls, a port of the mask up and enabled throughout), and within 30 and 66 cycles for owners releasing within 4 cycles; the longest tasks (`order` and `progress`) took 54 to 159 s of their 290 s limit in our runs, depending on load, `order` reached the limit once at a load average of 16, and `gap` took 16 to 33 s | `make formal` |
| Worst setup slack after layout, slow (WC) and fast (BC) corner | not negative | +513.5 ps, +1,096.6 ps | `make pnr` |
| Worst hold slack after layout, WC and BC | not negative | +51.0 ps, +14.2 ps | `make pnr` |
| Router DRC violations, unrouted nets | 0 | 0, 0 of 28,886 | `make pnr` |
| Cells after layout, fill excluded | | 29,644 (1,204 taps), 4,288 um2, core 8,592 um2 at 50 % | `make pnr` |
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
| Standard cells, default build, macros excluded | | 11,506 (2 RAM macros) | `make test` (synthesis) |
| TMR build over the plain build | the router's 1.20 | 1.347 (plain 8,541), missed | `make test` (synthesis) |
| Setup slack at 2.5 ns, slow corner, before layout | not negative | +399.4 ps (plain build +485.2 ps) | `make test` (synthesis) |
| RTL line and branch coverage | 90 % | 100 % of 132 lines and 182 branches after 19 excluded points, 57 of 57 cover points | `make coverage` |
| Twin filter proofs at 2, 3 and 4 entries, with and without TMR | no tag committed twice while its entry lives, a hit frees exactly its entry, one verdict per check, twins meeting get one commit and one drop, insertions and aging steps meeting a check as specified | all proved unbounded, each task 2 to 39 s of its 290 s limit; 13 deliberate bugs all caught | `make formal` |
| Worst setup slack after layout, WC and BC | not negative | +708.0 ps, +1,181.6 ps | `make pnr` |
| Worst hold slack after layout, WC and BC | not negative | +67.0 ps, +13.7 ps (into a RAM macro) | `make pnr` |
| Router DRC violations, unrouted nets | 0 | 0, 0 of 13,020 | `make pnr` |
| Cells after layout, fill excluded | | 13,889 (1,105 taps), 2,652 um2, core 5,565 um2 at 48 % | `make pnr` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr` |
| Synthesized netlist: a receive-side test against the model, and control outputs known after reset from X | pass | pass | `make pnr` |
| Mutants caught | 30, at most 2 waived | 30 of 30, none waived (one row that did not build was replaced by a new draw) | `make mutants` |
| Protocol models | no error, every variant fails as expected | 3 models and 19 variants as expected | `make model` |

The synthesis slack is the synthesis tool's figure with an ideal clock and estimated wires.
The layout figures were measured on the present RTL, with the clock uncertainty, input driving
cells and output loads of the constraints. See `syn/pnr/README.rst`.

## Known issues

- TMR and parity add 24 % to the router's cell count against the 20 % limit (`make synth`:
  24,042 against 19,346 cells, 1.243). Two attempts were made after release 1.0. The first
  protects each register by what an upset of it must never cause: the replica pairs are joined
  over the block and the odd replica is named once, and the held header and the scrub period
  carry parity instead of replicas (1.27 to 1.24). The second, measured but not merged,
  reached 1.226 and then left the build without TMR with negative setup slack. About 830 more
  cells would have to go. See the TMR cost section of `syn/README.rst`.
- The synthesis report's cost checks of the TMR wrapper are missed: 9 of the 645 votes are
  built from gates shared with the flags instead of one majority cell, and the flag cells of
  the block (1,689) exceed two XOR a bit and two OR trees (1,678), the candidate register of
  the allocator's select stage alone taking 60 cells for 17 bits (`syn/known_misses.txt`).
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
- The formal tasks `order` and `progress` run on the RTL and are the longest. Their times vary
  most with the machine's load on eight cores, from 65 s and 54 s at a load average of 5 to 8
  up to 123 s and 120 s at 9 to 14. On the current RTL `order` took 159 s in one run and reached
  the limit once at a load average of 16 (`make formal`).
- The first mutant draw picked `stuck_at_1` for 18 of its 30 rows, because the operator seed
  started with a prefix shared by every line. Those rows were kept as drawn. Later draws spread
  over the operators (`dv/mutants/README.rst`).
- `rst_ni` is a false path, so reset recovery and removal are not checked in the block
  (`syn/pnr/README.rst`).

Dual-network interface:

- TMR and parity add 35 % to the interface's cell count (`make synth`: 11,506 against 8,541
  cells, 1.347) against the router's 20 %, which it aims at. No attempt to cut the cost has been
  made yet. The receivers (107 TMR bits each) and the disagreement counters of the registers
  carry most of it (`doc/design.rst`, `syn/known_misses_dn.txt`). The twin filter's aging count
  and the registers' aging-tick count are now voted, so that an upset of either can no longer
  free aged entries early (review rows DN-21 and DN-22). Synthesis builds the votes of the
  filter's aging count from gates shared with its flags (five to eight of its eight bits in our
  runs), and the flag cells exceed their budget by 28.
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
