Verification plan
=================

The router is verified against one transaction-level Python model (``dv/model``), written
from the interface specification by engineers who had not read the RTL. A cocotb testbench
drives a codec model at every link port and an APB agent, behind a small harness
(``dv/tb/wwk_tb.sv``). The scoreboard checks that every packet leaves exactly once, on a port
of its effective mask, byte for byte as the model predicts, and in order among packets of one
input to one output. The RTL carries concurrent assertions at the end of every module, and a
failed assertion fails the run.

The same tests run on the team simulator (``make test``) and on Verilator
(``make test-verilator``), which measures line and branch coverage. Every test has a cycle
watchdog and a fixed seed.

Top-level tests
---------------

=========================  ==================================================================
Module                     Checks
=========================  ==================================================================
test_path                  use case 1: random packets of 0 to 300 bytes behind chains of path
                           headers on all 16 inputs, random backpressure and gaps
test_logical               logical addresses with and without deletion, both priorities,
                           masks with port 0, a table write racing a lookup of the same entry
test_groups                use case 2: overlapping groups, links dropping and returning,
                           mixed priorities
test_corners               header then EOP, invalid and empty packets, disabled ports, link
                           loss mid-packet on either side, disable of a waiting request
test_link_pulse            a link fall or error pulse in each cycle around a waiting
                           request's grant, checked against the grant cycle, and a fall,
                           error pulse or return from the cycle before a time-code arrives
                           to the cycle after it is compared
test_timeout               timeout with tx ready held low, timeout before the grant
test_review                design-review cases DR-1, DR-2, DR-3, DR-5, DR-6, DR-9
test_reset                 reset in mid-traffic, a transfer in the first cycle after reset,
                           random start state
test_reset_access          APB and command accesses in the first cycle after reset, reset
                           during a command, a table access or a register transfer whose
                           master is not reset
test_perf                  latency, permutation throughput and group busy figures
test_registers             reset values and access rules of the register map
test_apb                   back-to-back register transfers with no wait state, with
                           unmapped and table addresses among them, table-window accesses
                           under full lookup load, APB inputs changing inside idle, setup
                           and access cycles, PREADY low outside access phases
test_config_race           an APB transfer and a command on one register or table entry,
                           with the APB setup phase swept across the command's access
test_commands              use case 4: command packets, every status and drop case
test_timecode              use case 5 and DR-10
test_upset                 use case 3: single upsets of TMR replicas and parity-protected
                           registers under traffic, every parity register flipped in turn,
                           the buffer flag sweep, slot-mask parity re-request, the interrupt
                           state, held-header upsets while lookups wait, a retry that meets
                           a failed held header, upsets that meet in one cycle
test_staged_write          upsets of a table write that waits for the reset-time clear
test_stress                random link drops and short timeouts under traffic
=========================  ==================================================================

Upsets
------

The upset tests find every ``wwk_tmr_reg`` and ``wwk_parity_reg`` instance by walking the
hierarchy, and fail if the TMR build shows no replicas or no parity flop. A flip is made
between a falling and the next rising edge, and the model is told of it:

=============================  ===========================================  ================
Flip                           Counted in                                   IRQ bit
=============================  ===========================================  ================
one replica of a TMR register  DISAGREE of that replica, one per flip       0
replicas upset in one cycle    DISAGREE of the replica the model names      0
value or parity flop           PARITY_ERRORS, one per flip                  6
held header, under traffic     PARITY_ERRORS, one per flip                  6
slot-mask bit, waiting input   PARITY_ERRORS, one or more                   6
=============================  ===========================================  ================

The held-header test flips the header of an input that waits for its lookup in most draws, so
that the copy from the buffer is taken. Every packet must arrive exactly and every flip must
count once. The retry test fails the held header of a waiting request and then its slot
mask, one cycle apart or in the same cycle. The packet must leave on no port, the input must
take its end marker, and PARITY_ERRORS and IRQ_STATUS must follow the model, with
INVALID_FLAGS unchanged.

A parity-protected register is rewritten every cycle, so a flip fails its check in exactly
one cycle. A slot mask fails its check until its input loads it again, which the
specification does not time, so the slot tests require the count to move and then to stop.
Slot masks of idle inputs may not be checked at all, and there only the interrupt bit is
held against the count.

The staged table write is flipped while it waits for the reset-time clear, in one replica of
the request and in one bit of the encoded word. The entry must then read back as written,
the entries whose index differs in one bit must stay clear, and a packet routed by the entry
must count one corrected error when the word was flipped.

Unit benches
------------

The allocator (``dv/unit/allocator``) and the routing table (``dv/unit/route_table``) have
benches of their own, each with an independent Python reference of the unit's rules. The
allocator is also proved at four ports with SymbiYosys (``formal/allocator``, see its README).

Measured targets
----------------

``make test`` measures and checks these figures. The limits are the specification's.

==============================================  ===========================================
Figure                                          Limit
==============================================  ===========================================
Header to first character, path address         5 cycles, output idle
Header to first character, logical address      8 cycles, output idle
Permutation of 16 long packets                  one character per port per cycle
Four inputs on a four-port group                every port busy at least 95 % of cycles
Time-code fan-out                               within 4 cycles
==============================================  ===========================================

Coverage
--------

``make coverage`` merges the Verilator runs and requires 90 % of the RTL's lines and of its
branches, with every exclusion listed with its reason in ``dv/coverage_waivers.txt``. It also
requires every cover point of ``dv/tb/wwk_cover.sv`` to be hit:

* a header followed directly by an end marker
* link loss inside a received packet, and at an owned and at a closing output
* a closing output writing its EEP, and an input abandoning its output
* a grant meeting a withdrawal, a disable withdrawing a request, a slot parity re-request
* an uncorrectable lookup, and a table write meeting a lookup
* all 16 links transmitting in one cycle
* a forwarded time-code, an invalid destination, a timeout
* an APB table-window access, one with wait states, and two APB transfers back to back
* a command reply entering input 0

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of the RTL and runs
the row's tests against it. These are deliberate test bugs and never touch the design.

Dual-network interface
----------------------

The dual-network interface (``wwk_dual_net``) has a testbench of its own in ``dv/dn``, built
like the router's. A transaction-level Python model (``dv/dn/model``) was written from the
interface specification without reading the RTL. A cocotb environment serves every port from
one coroutine at the falling clock edge, behind a small harness (``dv/dn/tb/wwk_dn_tb.sv``).
The harness builds the interface with the default sizes but with AgeTickCycles 16 and AgeMax
16, so an aging period lasts at most 256 cycles and the quiet time after reset 768 cycles.

We model the two networks as the far ends of the two links. On each network a codec model
takes the interface's copies with random backpressure, and drives link losses and error
pulses. A network model carries every copy addressed to this node back to the receiver of the
same network after a transit time drawn for each copy, so copies overtake each other by up to
the spread of that time. It can lose a copy, cut it short with EEP as a router does after a
link loss, or drop the link while the copy comes in. Remote nodes, with source addresses of
their own, send copies straight into both receivers with a chosen skew. For the sequence wrap
the harness holds a bulk source. It sends minimal host packets to the node itself while the
Python loop sleeps, hands every copy straight back to the receiver of its network, and checks
the sequence number of every copy.

The environment checks three things against the model:

* Transmit. A copy names its host packet by its sequence number. It must be the tag, the
  host's data bytes and the host's end marker with bits 7:1 clear, or a prefix of that when
  its link fell, or a prefix and EEP after a timeout. In tests without link events every valid
  host packet must appear, with consecutive sequence numbers, on every network that qualified
  when its header was taken.
* Receive. Every copy is judged as its receiver took it: cut, bad, or checked by the twin
  filter. The filter model holds the entries, the insertion pointer, the age bits and the
  arbitration of checks in the same cycle, and it ages on the schedule of the specification,
  counted from the reset release. It times every check as the specification does: asked in
  the cycle after the EOP, granted round-robin, answered in the next cycle, after every
  verdict and aging step before it. No verdict is left open, also next to an aging step, and
  the counters must match the model exactly.
* Host. Every packet the host takes must be the oldest committed packet of one network.

At the end of every test the counters and IRQ_STATUS are read and compared with the model, each
read placed away from an aging step. The model's own tests run with ``make -f dv/dn/dn.mk
test-dn-model``, part of ``make test``.

Tests
~~~~~

================  ======================================================================
Module            Checks
================  ======================================================================
test_smoke        registers after reset, packets to this node over both networks
test_tx           header latency and rate, invalid host headers, a network disabled,
                  down, stuck (timeout, out of service) and returning, a header waiting
                  with no network, the copy choice in the first cycle a network
                  qualifies, a link-error pulse or fall around the copy choice, link
                  loss mid-copy, no copy left, quiet time after reset (DN-3), CTRL at
                  the copy choice, end-marker bits, the timeout count restarting,
                  TIMEOUT_LIMIT written while a copy is blocked, copies longer than the
                  buffer
test_rx           short, too long, wrong-destination and bad-source copies, EEP and link
                  loss, an end marker in the cycle of a link-error pulse, a bad copy
                  taken without waiting for room, buffer limit and rounding to four
                  characters, twins in either order and with EOPs in the same or
                  adjacent cycles, long overlapping copies with the timeout off (DN-1),
                  a cut first copy, NODE_ADDR at the destination byte, filter full and
                  eviction, expiry, a remote sequence wrap, a receiver reset between
                  twins (DN-4), host backpressure by commit depth and buffer room,
                  commit latency, the order of the host merge, the twin of an evicted
                  tag one cycle after the eviction
test_aging        aging steps against the model's schedule for four periods, a verdict
                  and an aging step in the same cycle (three sweeps of the EOP across the
                  step, one with the twin granted a cycle late)
test_regs         reset values, map, paddr[1:0], byte lanes, AGE_PERIOD clamping,
                  counters and interrupts, W1C by lane, irq_o one register behind
                  IRQ_STATUS and IRQ_ENABLE, a counter or interrupt clear in the cycle
                  of its event, TIMEOUT_PRESCALE 0, no wait state and PREADY low outside
                  access phases
test_reset        reset while the host sends, while copies arrive and while the host
                  receives, each with an APB access in the first cycle after reset;
                  outputs low during reset with every input active; copies offered
                  through a reset taken in the first cycle after it
test_random       random traffic with backpressure and reordering; with lost and cut
                  copies; with link drops; with CTRL changes, link drops and resets;
                  with long spells of a stuck network under a short timeout; twins
                  skewed across aging steps at AGE_PERIOD 1 to 3
test_upset        one TMR replica flipped at a time, parity flops flipped, a replica of
                  a receiver's tag flipped as its copy arrives and around its EOP,
                  parity flips under dense twin traffic, the parity bit of a filter
                  entry flipped before its twin arrives
test_upset_check  a replica of a receiver's tag flipped while its filter check waits for
                  the other receiver's, also to a tag the filter holds
test_upset_filter a replica of the filter's aging count flipped in mid-period (no early
                  expiry, DISAGREE counts it), a replica of the aging-tick count flipped
                  in the last tick of a period (the step keeps its cycle, twins judged
                  just before it are dropped), every bit of the hit register flipped
                  around verdicts (PARITY_ERRORS counts each flip once)
test_entry_upset  a tag bit of a filter entry flipped to another first copy's tag: idle,
                  while its check waits, and beside a good entry
test_perf         throughput, latency and per-packet overhead (DN-5)
test_wrap         the node's sequence number from 65,535 to 0 with every packet coming
                  back once (DN-2), saturation of SENT_A, SENT_B, TWINS and DELIVERED,
                  the aging schedule after the bulk source, a reused remote tag dropped
                  within three aging periods of its old copy and delivered at three
test_plan         every counter saturating, both links lost with the host's end marker
                  waiting, a reset inside the quiet time, a reset at each cycle of a
                  register read
test_filter_small the commit rule at FilterEntries 2, an eviction meeting a compare, a
                  full filter holding no check, random twins in a small filter (``make
                  test-dn-small``, part of ``make test``, simulator only)
test_system       two interfaces through two routers, clean and with links dropping,
                  link events at the copy choice (``dv/dn/sys``)
================  ======================================================================

The suite runs on the simulator (``make test-dn``, and ``make test-dn-notmr`` for the build
without TMR, both part of ``make test``) and on Verilator (``make test-dn-verilator``, part of
``make coverage``), which merges line and branch coverage over the runs and requires 90 % of the
interface's lines and branches, with every exclusion and its reason in
``dv/dn/coverage_waivers.txt``, and every cover point of ``dv/dn/tb/wwk_dn_cover.sv`` hit:

* a commit and a twin drop on each network, twins whose EOPs are taken in the same and in
  adjacent cycles
* each ending of a copy on each network: EEP, link down, link-error pulse, fewer than 4
  characters, another destination, a source out of range, more than BufChars characters
* on transmit, a copy abandoned by the timeout on each network, a host packet with no network,
  a copy stopped by a link loss, an invalid host header, the sequence number wrapping
* an eviction, an expiry, a verdict in the cycle of an aging step
* a host character waiting in the quiet time, and the first packet taken at its end
* a reset while the host sends, while a copy comes in, with a committed packet not yet read,
  between the two copies of a packet, in an APB access, in the quiet time, and held 8 cycles
* the interrupt, and every counter saturating

A reset is counted only when the clock ran into it at its usual period, so the reset at the
start of every test does not count. The exclusions are line points of named property
declarations and the branches of functions that end in ``return``, which Verilator 5.052 never
counts. A waiver that matches no point fails the report. Every test has a fixed seed and
a cycle watchdog. ``DN_SEED`` other than 1 moves every test to other seeds, and ``DN_TRACE=1``
in the environment logs every verdict, aging step and host packet. In the build without TMR
the four tests that flip a replica of a receiver's tag are skipped, because that build has no
replica.

Figures
~~~~~~~

The figures below were measured by ``make test-dn`` (test_tx, test_rx and
test_perf for the latencies and rates, test_wrap for the rate of minimal packets to the node
itself).

================================================  ==========  ======================
Figure                                            Target      Measured
================================================  ==========  ======================
host header to the header on both networks        3 cycles    2 cycles
committed copy's EOP to its first host character  4 cycles    4 cycles
host transmit, inside a packet after the tag      1 a cycle   1 a cycle
both networks, inside a copy                      1 a cycle   1 a cycle
host receive, inside a packet                     1 a cycle   1 a cycle
host held per packet for the tag                  3 cycles    3 cycles
host receive, cycles between packets              none given  2
receive, net_rx_ready low after an EOP            none given  about 2 cycles a copy
minimal packets back to back, transmit only       none given  5.00 cycles a packet
minimal packets back to back, to the node itself  none given  8.00 cycles a packet
================================================  ==========  ======================

Limits and open points
~~~~~~~~~~~~~~~~~~~~~~

* An abandoned copy whose buffer still held the end of the previous packet leaves as a lone
  EEP, an empty packet that routers discard. We read "appends EEP after what it holds" as
  allowing this. A lone EEP after a link loss fails the test.
* DN-2. With the defaults the specification asks the fastest source to average at least 12
  cycles a packet. The interface itself sends minimal packets back to back at one every 5
  cycles (test_perf), so keeping a source below that rate is left to the integrator. The wrap
  is tested on the test build only, where three maximum aging periods last 768 cycles.
* The parity bit of a filter entry is not held in a ``wwk_parity_reg``, so the hierarchy walk
  does not find it. ``test_upset.test_filter_entry_parity`` finds the entry that holds a first
  copy's tag by name and flips its parity bit: the twin must be committed and counted once, and
  a third copy with the same tag dropped.
* Random tests can break the integrator rule on skew when a slow host lets copies queue for
  more than an aging period (256 cycles in the test build). The model then predicts the
  duplicate that the specification allows.
* The wrap at the three-period limit is tested with a remote tag reused after its old copy's
  longest transit. Sending 65,536 packets within three aging periods is not possible in the
  test build (768 cycles), and at the default aging it would take about 800,000 cycles.
* AGE_PERIOD is written by the environment only more than 4 cycles away from an aging step,
  because the model takes a write when it is called and not in the APB setup cycle.
* The bulk source is started with an empty filter, because the model moves its insertion
  pointer by the packet count without seeing those verdicts.
* A clear in the cycle of its event is tested for DELIVERED, CUT_A and IRQ_STATUS bit 5 only.
* IRQ_STATUS bits 0 and 1 are raised only by the upset tests, and DISAGREE_0 to 2 are checked
  against one flip of one replica at a time.
* The small-filter build runs on the simulator only, so its runs add nothing to the coverage
  figures.

System test
~~~~~~~~~~~

The system test (``dv/dn/sys``) connects two interfaces to two router instances, one router a
network. It configures the routing tables over APB, sends random packets both ways under
host backpressure, and drops one link at a time so that one copy of every packet survives.
Every packet must arrive exactly once with its tag, and the counters of both interfaces must
match the test's own count. Each run also checks that the copies kept the integrator rules.

The protocol models in ``formal/murphi`` are run by ``make model``, outside CI.

Payload EDAC controller
-----------------------

The EDAC controller (``wwk_edac``) has a testbench of its own in ``dv/edac``, built like the
interface's. The transaction-level model (``dv/edac/model``) was written from the
specification without reading the RTL. It keeps each word's data and its stored bits, so it
knows the error class of every word from the check matrix of the design notes, and it follows
the write-back, scrub, counter, log, interrupt, injection and init rules of the specification.
The harness (``dv/edac/tb/wwk_edac_tb.sv``) builds the default configuration, and the defines
``WWK_EDAC_BANKS`` and ``WWK_EDAC_BANK_WORDS`` build others. Tests flip bits of stored words
through the RAM wrapper's model, and of held write data through the issue stage's code
registers.

The environment drives requests with random gaps, takes responses with random backpressure and
runs APB through cocotbext-apb. It checks every response against the model in request order,
and after every host write it reads the stored word and compares it with the model's encoding
of the data, injected flips included. The checker of the EDAC proofs
(``formal/edac/wwk_edac_check.sv``) is bound into every simulation. A cycle watchdog ends a run
that stops making progress.

Tests
~~~~~

================  ======================================================================
Module            Checks
================  ======================================================================
test_random       random reads and full and partial writes over all banks, runs on a few
                  hot words, request and response backpressure, scrubber on
test_perf         one access a cycle on every bank and across banks, read latency 3,
                  partial writes one every two cycles in a bank and two every three
                  alternating, reads behind a partial write, the response buffer under
                  backpressure, the wait bound of an oldest request, init time after reset
                  and after a software start, write-back and scrub starvation under
                  full-rate partial writes, the cost of a starving write-back
test_regs         reset values and map, byte lanes, counters saturating and clear meeting
                  an event, APB racing host traffic, injection and partial-write errors
test_reset        reset alone in mid-traffic, a host request and an APB access in the
                  first cycle after reset, a random start state, reset while idle, in
                  mid-traffic, during the sweep and during a drain, init start in
                  mid-traffic
test_scrub        sweeps and SWEEPS, SCRUB_PERIOD written mid-sweep, period 0, SCRUB_EN,
                  SCRUB_POSITION kept
test_errors       every row of the error table with counters, log and interrupt, the
                  all-zero and all-ones raw words (ED-2), single and double flips under
                  traffic
test_held         flips of held write data of full and partial writes in the input
                  register and in decode (ED-1)
test_init         init start with a write-back waiting (ED-3), with partial writes and
                  scrub reads in flight
test_inject       injection across banks with partial and full writes in flight (ED-5),
                  arm and a write in one cycle, a failed partial write and a write-back
test_upsets       one flip of a random replica of every TMR register and of every parity
                  register under traffic
test_writeback    a partial write, a full write and a read meeting a waiting write-back
test_counters     every counter saturating after a preload, with real events
test_murphi       one test per counterexample of the protocol model
================  ======================================================================

The same tests run on Verilator (``make test-edac-verilator``, part of ``make coverage``), which
requires 90 % of the lines and branches of the EDAC's files and the 39 cover points of
``dv/edac/tb/wwk_edac_cover.sv``. Every waived point is listed with its reason in
``dv/edac/coverage_waivers.txt``. The points are observed at the ports and registers: each
row of the error table by source, write-backs cancelled and skipped, starvation taken by a
write-back and by the scrubber, a request meeting a reserved slot, init with a write-back
waiting, injection on a full and on a partial write, four reset cases and every counter
saturating.

Known limits
~~~~~~~~~~~~

* The model does not predict when the scrubber reads. Tests that flip bits keep the scrubber
  off or report the scrub reads they see, and SCRUB_POSITION and SWEEPS are checked against
  bounds.
* The model takes the decode cycle of a response as the edge before the response shows, which
  is exact only while the host takes every response at once.
* The one-bank and four-bank builds run by hand, not in CI.
