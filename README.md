# Wewak-RTR

Wewak-RTR is a 16-port SpaceWire-style wormhole packet router with an internal configuration
port, written in SystemVerilog for a radiation-tolerant onboard network chip. It targets one
400 MHz clock in ASAP7. It is our own design in the SpaceWire style and claims no compliance.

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
- Triple-modular-redundant control state with per-replica disagreement counters.
- One register file behind APB4 and command packets (CRC-8 checked, replies routed as packets).
- Time-code distribution to every other up port.
- Spill on link loss, invalid destinations and timeouts.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file, file list `rtl/wwk_router.f` and one per reduced build (`rtl/wwk_router_notmr.f` and so on) |
| dv/ | Python reference model, cocotb testbench, unit benches |
| formal/ | SymbiYosys proofs |
| doc/ | interface specification, design notes, design review, verification plan |
| syn/ | constraints |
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
| `make lint` | Verilator `-Wall` and slang on the four builds (default, no TMR, no time-codes, neither), waivers in `rtl/lint.vlt` |
| `make elab` | the synthesis tool's elaboration check on the four builds: no latch, loop, undriven or multiply driven net |
| `make test` | top-level cocotb tests on the default build and on the builds without TMR and without time-codes, the allocator and routing-table benches, the model's own tests, and `make synth` for the cell and timing figures |
| `make coverage` | the top-level tests under Verilator, then 90 % of RTL lines and branches and every cover point of `dv/tb/wwk_cover.sv` |
| `make formal` | SymbiYosys proofs of the allocator at four ports |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of the RTL |

`make synth` synthesizes the default build and the build without TMR against the ASAP7 slow
corner and writes `build/syn/report.txt`. A missed cell budget is printed as MISSED there and
stands in the known issues below. The commands of the team's tools
are kept in `tools/`, and `tools/README.rst` says which tool runs each step.

## Measured results

| Figure | Target | Measured | Target that measures it |
|---|---|---|---|
| Header to first character, path address | 5 cycles | 5 | `make test` (test_perf) |
| Header to first character, logical address | 8 cycles | 8, also with scrubbing and table reads | `make test` (test_perf) |
| Permutation of 16 long packets | 1 character per port per cycle | 1.0000 on every port | `make test` (test_perf) |
| Four inputs on a four-port group | every port busy at least 95 % | 97.4 % to 97.8 % | `make test` (test_perf) |
| Time-code fan-out | within 4 cycles | 2 cycles | `make test` (test_timecode_latency) |
| Standard cells, default build, macro excluded | under 35,000 | 27,803 | `make test` (synthesis) |
| TMR build over the plain build | at most 1.20 | 1.37 (plain 20,305) | `make test` (synthesis) |
| Setup slack at 2.5 ns, slow corner, before layout | not negative | +60.8 ps (plain build +108.2 ps) | `make test` (synthesis) |
| Flops per protected bit | 3 | 3.000 over 1,191 bits | `make test` (synthesis) |
| RTL line and branch coverage | 90 % | 97.2 % lines, 96.1 % branches, 17 of 17 cover points | `make coverage` |
| Mutants caught | 30, at most 2 waived | 30 of 30, none waived | `make mutants` |
| Allocator proofs at four ports | no output with two owners, grant within a stated bound | ownership, order and progress proved unbounded; grant within 22 cycles for high-priority requests (owners releasing within 2 cycles); low-priority bound undecided | `make formal` |

The slack is the synthesis tool's figure with an ideal clock and estimated wires. Layout has
not been run, so no routed timing exists yet.

## Known issues

- TMR adds 37 % to the cell count against the 20 % limit (`make synth`: 27,803 against 20,305
  cells). Two attempts were made: the wrapper now builds the next-state logic once (from 2.52
  times to 1.48 times), and the disagreement flags are formed per register (to 1.37 times). The
  remaining gap needs about 540 fewer protected bits, see the design notes.
- The formal grant bound is proved only for high-priority requests, and on an abstraction of
  the allocator that is limited by the properties proved on the RTL. The low-priority bound
  (46 cycles, through aging) did not decide within the time limit, so its tasks (`aging`,
  `bound_low`) run only by hand and `make formal` leaves them out. Simulation checks the
  low-priority bound (`test_low_priority_bound`, allocator bench `test_grant_bound_fair`).
- `make pnr` (layout, routed timing at both corners, equivalence of the routed netlist, the
  gate-level test and the X-start reset check) is not built yet.
- The synthesis estimate of layout timing leaves only a few picoseconds on the APB path from
  `apb_req_i` to `apb_rsp_o`, which is combinational because register accesses answer without
  a wait state.
- The TMR build protects the table-request index and entry of the configuration port only
  through the protected valid bit, so an upset of those data bits while a table write waits
  writes the wrong word.
- The interrupt status and `irq_o` registers are plain flops, so an upset can set or clear a
  pending cause. The counters and sticky flags still hold the evidence.
- An input that is discarding a packet whose codec stops sending without a link loss waits for
  the end marker indefinitely. It holds no output meanwhile, and its own later packets wait.
- The mutant draw picked `stuck_at_1` for 18 of the 30 rows, because the operator seed starts
  with a prefix shared by every line. The table was kept as drawn.
