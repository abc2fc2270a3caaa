# Kladno-LDPC

Kladno-LDPC is a non-binary LDPC codec subsystem for quasi-cyclic codes over
GF(4), GF(8) and GF(16) with up to 2,048 symbols, and also over GF(32) and
GF(64) on its wide-field build. Its decoder replaces every
node operation with lookup tables designed by the information bottleneck
method and passes 5-bit messages between 16 lanes. Software posts decode,
encode and profile-load jobs as descriptors on four rings in memory, and the
block moves all data over one AXI4 master. The RTL is Verilog-2005 with bound
SystemVerilog checkers, written for ASAP7 at 384 MHz.

This is version 1.0, the first release. The `BUILD` register reads version 1.

```
             s_axil (32b)                                   m_axi (128b)
                 |                                               |
          +--------------+   jobs, done   +---------+  9 clients |
   irq <--| kl_regs_jobq |<-------------->| kl_dma  |<-----------+
          +--------------+                +---------+
            |load  |enc  |dec                 ^
            v      v     v                    |
 +----------------+ +------------+ +-------------+  channel memory  +----------------+
 | kl_profile_tbl | | kl_encoder | | kl_frontend |----------------->| kl_msgmem_perm |
 +----------------+ +------------+ +-------------+   (ping-pong)    +----------------+
        |  256-bit table broadcast          | job             steps ^     | lane buses
        v                                   v                       |     v
 +-------------+  bank control   +-------------+            +---------------------+
 | kl_lane_tbl |<----------------| kl_iter_ctl |            | kl_cnp, kl_vnp      |
 | 8 pair banks|------------------------------------------->| 16 lanes each       |
 +-------------+        table lookups       | job           +---------------------+
                                            v
                                      +-----------+
                                      | kl_output |--> result, completion
                                      +-----------+
```

## Features

- AXI4-Lite register port, four descriptor rings with strict priority,
  per-ring in-order completion records, interrupt, ring abort, and a HALT
  control that drains every burst before the block is reset alone. A
  finished job whose record waits for its ring's order moves into that ring's
  record store and frees its job entry, so one ring's long decode never holds
  up the other rings.
- AXI4 128-bit master with eight read and eight write bursts outstanding, one
  ID per client, bursts split at 4 KB, and SLVERR or DECERR returned as a job
  status. Every read client asks only for beats it has room for and takes
  each beat in the cycle it arrives, so `RREADY` stays high while read bursts
  are outstanding.
- Four resident profiles, each validated on load (structure, ranges, cyclic
  staircase parity and its label ratio, and the message width and field
  limit that its tables were made for), with four iteration phases of tables
  in a 64 KB store on SRAM macros.
- A wide-field build (`GF_M_MAX` = 6, 6-bit messages) that decodes and
  encodes GF(32) and GF(64) codes beside the smaller fields, with 576-word
  phase images in a 288 KB store and a frontend chain of up to five channel
  tables. The other builds keep `GF_M_MAX` = 4.
- Frontend with chained two-input channel tables at four symbols a cycle,
  shortening, column and tail puncturing, a circular buffer with repetition,
  HARQ combining through two dual-port copies of the combine table, and a
  ping-pong channel memory.
- Encoder with partial syndromes through the wrap-and-rotate access, a cyclic
  staircase solve and rate-matched output.
- Lookup-table decoder with 16 serial check-node lanes (forward and backward
  chains, two row groups overlapped), 16 variable-node lanes, a
  wrap-and-rotate edge memory, early stop on a zero syndrome and a final
  check. Each lane pair holds ping-pong banks of a phase's check-node tables
  and of its variable-node tables. The check-node set of the next phase loads
  during the variable-node pass before the switch and the variable-node set
  during the new phase's first check-node pass, so no table is loaded for a
  phase that a job does not enter, and a load that no job needs any longer
  is cancelled.
- A layered schedule beside flooding, chosen per profile by a header byte
  (version 3 images). An iteration runs the base rows as layers in the
  row-order list's order, each layer forming its variable-to-check messages
  from the channel index and the newest messages of the column's other
  edges, with one message per edge in two edge memory copies (the second
  one is idle in flooding jobs). A layer starts after the last write of the
  one before it. The decoder stops after Mb consecutive clean layers (zero
  syndrome, no decision changed) counted from iteration 2, and both table
  sets of a phase load once the job is sure to enter it. Layered and
  flooding jobs mix freely, and the table designer makes layered images of
  the default, GF(16) rate-2/3 and GF(64) profiles by density evolution in
  layer order. `TABLE_WAIT` counts the cycles the decoder waits for tables.
- Result packing with a CRC-16 or CRC-24 check, and lane activity counters.
- Jobs are dispatched only to a unit that can take them, so a long decode
  holds up no encode or profile load queued behind it.
- One synchronous reset, registered once inside the block, and every AXI
  valid and ready output straight from a flop.
- Every register bank that keeps its contents over many cycles is clocked
  through an integrated clock gate whose enable is the write enable it
  replaces (the count is under Measured results). A scan test enable
  (`test_en`) opens every gate. Lanes, memories and table banks are quiet
  within 16 cycles of the queue going empty, and a bound checker holds every
  top-level test to that.

The interface is specified in `doc/interface.rst`, the microarchitecture in
`doc/architecture.rst`, the design review in `doc/design_review.rst` and the
test plan in `doc/verification.rst`. Software sees the block through
`sw/kl_regs.h`.

## Build and test

```
make test      # unit and top-level tests (the CI test command)
make lint      # Verilator -Wall and slang on every shipped build, the stop of an illegal field limit, and the generated GF inverse tables
make elab      # elaboration with the chip rules: no latch but the clock gates' own, no loop, undriven or multiply driven net
make mutants   # deliberate one-line faults, each against its test
make formal    # SymbiYosys proofs at small sizes
make coverage  # line, branch and cover-point coverage of the unit tests under Verilator
make synth     # full-size synthesis and timing of one build (SYNTH_BUILD, the default build unless named), outside CI
make pnr       # layout of the reduced build and equivalence of the routed netlist, outside CI
make netlist   # the reduced build's netlist replays a decode and leaves reset known from x, outside CI
make accuracy  # frame error rates of the table decoder against sum-product, outside CI
make accuracy-split  # the default and GF(16) profiles' loss by message width and phases, outside CI (hours)
```

`.ci/run` installs what the checks need and runs `make test`, `make lint`,
`make elab`, `make mutants`, `make formal` and `make coverage`. The tools
that run each step, and their versions, are listed in `tools/README.rst`.
The last clean run of `.ci/run` (a fresh clone, an empty HOME, 8 cores)
took 39 minutes. `make test` took 1,331 s for 323 tests and one known
failure, and then `make coverage` (414 s) ran beside `make lint` (578 s),
`make elab` (7 s), `make formal` (358 s) and `make mutants` (61 s), which
take half the cores, one after the other, once the last test has started. The test runner prints
each test's wall, CPU and simulated time and starts the tests with the most
CPU time first, from the measured times in `dv/test_times.txt`.
Build parameters select the shipped builds in `rtl/build_*.f`: the default
(16 lanes, 6,144 edges, 5-bit messages) and test builds with 8 and 32 lanes,
2,048 and 12,288 edges, and 4- and 6-bit messages. The 6-bit build with 16
lanes (`rtl/build_m6.f`) is the wide-field build, with `GF_M_MAX` = 6. Every
other build has `GF_M_MAX` = 4, and an illegal pair of `GF_M_MAX` and
`MSG_W` stops elaboration. Every top-level test file runs on the default
build but the GF(32) and GF(64) cases, most of them also once from a random
register state. The two files of those cases (`test_wide_fields.py` and
`test_wide_tables.py`) run on the wide-field build only. Every other build
runs the other files too, but for the review cases of the narrow fields,
which run on the default build, the read pacing tests, which run on the
default, 8-lane and wide-field builds, and the requirements' targets, which
need the default profile and so run where it fits (default, 32-lane and
wide-field builds), and the tests of encodes cut short, whose Z = 16 code
does not fit the 32-lane build. The layered schedule's tests run on the default build,
but for its default code, which runs on every build, and its GF(64) case,
which runs on the wide-field build. `doc/verification.rst` lists them.

The phase table store and the table load time follow the message width and
the field limit. A phase image is a check-node set and a variable-node set,
loaded apart:

| build | phase image (check-node and variable-node set) | table store |
|---|---|---|
| 4-bit messages | 37 words of 256 bits (13 and 24) | 32 KB |
| 5-bit messages (default) | 118 words (42 and 76) | 64 KB |
| 6-bit messages, 32 lanes, `GF_M_MAX` = 4 | 400 words (144 and 256) | 256 KB |
| wide-field: 6-bit messages, `GF_M_MAX` = 6 | 576 words (288 and 288) | 288 KB |

## Measured results

The decoder figures were measured on the RTL of this version. The
synthesis, netlist and layout figures come from the RTL of commit fac5782,
from which this version's synthesized RTL differs only in the line layout of
one block of `kl_regs_jobq.v`. The accuracy figures of the default and
GF(16) profiles come from the reference model and the table images of
commit 32bcbad, which this version keeps.

| figure | result | target | measured by |
|---|---|---|---|
| latency, descriptor fetch to completion, 20 iterations, default profile | 14,708 cycles | at most 18,500 | `make test` (`top_targets`) |
| throughput, back-to-back decodes at 5.75 dB, the lowest point of the 0.25 dB grid where the model averages four iterations or fewer | 332.8 Mb/s at 384 MHz (4.00 iterations a job) | at least 150 Mb/s | `make test` (`top_targets`), point from `make accuracy` |
| check-node lane activity | 1.022 x edges x iterations | at most 1.05 | `make test` (`top_targets`) |
| check-node lane activity of the default profile on the 32-lane build, 160 cycles a pass | 1.044 x edges x iterations | at most 1.05 | `make test` (`top_targets_l32`) |
| variable-node lane activity | 1.009 x edges x iterations | at most 1.05 | `make test` (`top_targets`) |
| table set loads per job in steady state | 0 | 0 | `make test` (`top_targets`) |
| GF(64) on the wide-field build (4 x 8, Z = 128, 2,560 edges, designed tables): latency at 20 iterations, with its check-node, variable-node and syndrome activity and set loads | 8,974 cycles; 1.044, 1.019 and 1.006 x edges x iterations; 8 set loads | none | `make test` (`top_targets_m6`) |
| the same profile, 24 back-to-back decodes at 11.25 dB, the lowest point of the 0.25 dB grid where the model averages four iterations or fewer: throughput and set loads a job | 745.1 Mb/s (4.38 iterations a job); 1.33 set loads a job | none | `make test` (`top_targets_m6`), point from `make accuracy` |
| layered default code (the layered image of the default profile, default build): model mean iterations at 5.75 dB, throughput of 12 back-to-back decodes there, latency at 20 iterations | 3.10 iterations (flooding 3.98); 550.8 Mb/s at 3.17 iterations a job (flooding 332.8 Mb/s); 11,232 cycles (flooding 14,708) | none, reported | `make test` (`top_targets`) |
| the same: check-node and variable-node lane activity, against edges / lanes x layers run / Mb, and table set loads | 1.200 and 1.025; 8 set loads for a 20-iteration decode and 1.33 a job in the back-to-back run | none, reported (the activity target applies to the default flooding profile, known issues) | `make test` (`top_targets`) |
| the default image with the layered schedule on the 32-lane build | 863.3 Mb/s; 8,485 cycles at 20 iterations; check-node activity 1.400 and variable-node 1.050 | none, reported | `make test` (`top_targets_l32`) |
| layered table wait when only the last layer before a phase switch is not clean (default code, both sets of 118 words) | 134 cycles | none (the plan's budget is about 132) | `make test` (`top_layered_last_layer_wait`) |
| clock gates | 25,393 at the default build and 32,702 at the wide-field build, and no other latch (6,544 of the 6,898 added at the default build gate the words of the second edge memory copy) | | `make elab` |
| cells at the default build | 1,789,386, with 694,697 flops (477,605 of them in the lane tables), 25,392 clock gates, 28 SRAM macros and 16 register file macros (4 of them the buffers of the read fetch units of the samples and the encoder's information; the HARQ reader has none at 16 lanes) | | `make synth` |
| worst setup slack at the slow corner, 2.60 ns, same run | +138 ps by the layout estimate (from the registered reset to `m_axi_bready`); +247.6 ps with ideal clocks and wires by fan-out alone (from a ring's completion producer index to its count of used records) | 0 or more | `make synth` |
| the wide-field build, unit by unit (a lane table copy of 717,932 cells standing for the eight) | every unit meets the clock by the layout estimate but the lane table copy, which misses by 185 ps between its own ports (in known issues); with ideal clocks every unit meets, `kl_cnp` by +535.0 ps (+438 ps by the layout estimate), `kl_vnp` by +286.3 ps (+168 ps), `kl_msgmem_perm` by +635.6 ps (+74 ps), `kl_iter_ctl` by +573.0 ps (+756 ps) and `kl_profile_tbl` by +120.6 ps (+146 ps), these five run again on the layered RTL, `kl_frontend` by +158.3 ps (+174 ps by the layout estimate, both from the start of a fill to a read fetch unit's credit count, and no endpoint of the rate de-matcher among the 50 worst), `kl_encoder` by +193.7 ps (+2 ps by the layout estimate) and `kl_frontend_chan` by +178.3 ps (+15 ps) | 0 or more | `make synth-wide` |
| the check-node and variable-node units of the wide-field build with one lane table copy serving lanes 0 and 1 (845,604 cells, 306,476 flops) | +104.9 ps with ideal clocks, from the layered flag's input port (given 780 ps of the period) through the VN_A lookup, and +25 ps by the layout estimate from the bank select port through the copy to lane 0's backward chain; register to register every path meets by +548.4 ps, and the lookups of lanes 0 and 1 by +549.3 ps at the least (the layered VN_DEC lookup of the check-node lane; CN_CONV +614.3 ps), and the check-node syndrome, now an AND-XOR with a registered label matrix, by +1,670.4 ps (it missed by 71.4 ps with the field decoded in every lane) | 0 or more | `make synth-wide` (`kl_syn_lanes`) |
| layout of the reduced build (8 lanes, 2,048 edges, 4-bit messages), hold repaired at each corner | 778,795 cells and 42 macros, every net routed, 0 router violations; setup +249.2 ps at WC and +1,128.9 ps at BC; hold +54.6 ps at WC and +11.8 ps at BC; no slew, load or fanout violation | routed and clean, no negative slack at WC and BC | `make pnr` |
| the routed netlist of that layout against its RTL | proved equal | equal | `make pnr` |
| synthesized netlist of the reduced build: a profile load and a decode replayed from the model-checked RTL run | equal to the RTL on every known output bit over 2,594 clocks | equal | `make netlist` |
| the same netlist started from x | every AXI valid and ready output and `irq` known for 4,000 clocks after reset | known | `make netlist` |
| planted faults (45 rows, six of them drawn on the lines of the wide-field change, two on those of the read fetch unit, two on those of the shared read buffer and six on those of the layered schedule) | 40 killed, 3 proved equivalent, 2 waived | all killed, proved or waived (at most 2) | `make mutants` |
| line and branch coverage of the unit tests (34 tests under Verilator) | every RTL file and header at 100% of lines and branches but `kl_regs_jobq.v` at 99.3% of lines (135 of 136), `kl_regs_jobq_check.v` at 98.0% of branches (49 of 50) and `kl_output.v` at 93.1% of lines (175 of 188) and 97.4% of branches (74 of 76), whose misses are all in the constant function that builds the CRC matrices at elaboration; 251 of 251 cover points hit | 90% of lines and branches in every file, every cover point hit | `make coverage` |

Accuracy of the table decoder (reference model with the designed tables, 20
iterations, at least 50 frame errors a point) against double-precision
sum-product decoding of the same 4-bit samples, as Eb/N0 at FER 1e-2:

| profile | message width | sum-product | tables | gap | target | measured by |
|---|---|---|---|---|---|---|
| default, GF(4) rate 1/2 | 5 bits | 1.72 dB | 2.82 dB | 1.10 dB | at most 0.4 dB, missed | `make accuracy` |
| GF(16) rate 2/3 | 5 bits | 2.21 dB | 5.49 dB | 3.28 dB | at most 0.8 dB, missed | `make accuracy` |
| default | 6 bits | 1.72 dB | 2.57 dB | 0.85 dB | | `make accuracy` |
| GF(16) rate 2/3 | 6 bits | 2.21 dB | 5.18 dB | 2.98 dB | | `make accuracy` |
| default, layered tables and schedule | 5 bits | 1.72 dB | 2.57 dB | 0.85 dB (flooding 1.10 dB) | none for the layered schedule | `make accuracy` |
| GF(16) rate 2/3, layered tables and schedule | 5 bits | 2.21 dB | 5.39 dB | 3.18 dB (flooding 3.28 dB) | none for the layered schedule | `make accuracy` |
| GF(32) rate 1/2, 8 x 16 | 6 bits | above 1.2 dB (1.10e-1 there; the 1.4 dB point had not finished when stopped) | 6.70 dB | at most 5.50 dB | none | `make accuracy` (GF(32) and GF(64) alone) |
| GF(64) rate 1/2, 4 x 8 | 6 bits | above 1.4 dB (1.46e-2 there; the 1.5 dB point had not finished when stopped) | 11.02 dB | at most 9.62 dB | none | `make accuracy` (GF(32) and GF(64) alone) |

The default and GF(16) figures come from one `make accuracy` run with its
own sum-product curves, and the layered rows from a later run of those two
profiles, whose flooding and sum-product crossings repeated the earlier ones
exactly. There the default code averaged 3.99 iterations at 5.75 dB with the
flooding image and 3.12 with the layered one. The GF(32) and GF(64) figures come from runs of
those two profiles alone, whose sum-product curves were stopped before they
crossed FER 1e-2: the faster sum-product reference of this version (the same
results, checked frame by frame by `accuracy_sumproduct`) still took 86
minutes on three loaded workers to reach the points above.
`make accuracy-split` splits the gap of the default and GF(16) profiles by
message width and phases (its GF(16) figures come from the target's steps,
designs and curves, run one after the other by hand):

| default profile, tables against sum-product at FER 1e-2 | gap | measured by |
|---|---|---|
| 5-bit messages, four phases (the image) / one table set per iteration | 1.08 dB / 1.16 dB | `make accuracy-split` |
| 7-bit messages, four phases / one table set per iteration | 0.64 dB / 0.61 dB | `make accuracy-split` |
| 8-bit messages, four phases / one table set per iteration | 0.51 dB / 0.51 dB | `make accuracy-split` |

| GF(16) rate-2/3 profile, tables against sum-product (2.21 dB) at FER 1e-2 | gap | measured by |
|---|---|---|
| 5-bit messages, four phases (the image) / one table set per iteration | 3.28 dB / 3.17 dB | `make accuracy-split` |
| 7-bit messages, four phases | 2.66 dB | `make accuracy-split` |
| 8-bit messages, four phases (a design of 70 minutes) | 2.22 dB | `make accuracy-split` |

At q = 16 the wider messages gain 1.06 dB from 5 to 8 bits and are still
gaining 0.3 to 0.45 dB a bit at 8 bits, and the 64-letter channel index
alone costs sum-product 0.89 dB in density evolution. So most of the GF(16)
loss is in the alphabets, of the messages and of the channel index, and the
1.33 dB left at 8-bit messages mixes alphabet and method.

`dv/accuracy/README.rst` has the curves, the gap to unquantized sum-product,
the split of the loss and what was tried.

## Known issues

Each line is a known weakness, with its reason. None of them fails CI, and
none corrupts data or hangs the block.

- Pairs of short codewords (two short decodes of one profile sharing the
  lane array) are specified in `doc/interface.rst` ("Pairs of short
  codewords", `CTRL.PAIR`, `PAIRED`) and `doc/architecture.rst`, and the
  specification's review is in `doc/design_review.rst`, but the feature is
  not built yet. In this RTL `CTRL.PAIR` reads 0 whatever is written,
  `PAIRED` reads 0, and every decode runs alone.

- Accuracy targets missed: the default profile is 1.10 dB from sum-product
  at FER 1e-2 (target 0.4 dB) and the GF(16) rate-2/3 profile 3.28 dB
  (target 0.8 dB), at 5-bit messages (`make accuracy`). About 0.6 dB of the
  1.10 dB is the 32-letter alphabet, because 8-bit messages designed the
  same way are 0.51 dB away (`make accuracy-split`). One table set per
  iteration instead of four phases gains nothing measurable. Density
  evolution puts 0.13 dB of the rest on the 64-letter channel index and, by
  an extrapolation over the alphabet size, about 0.2 dB on the method
  itself. Of the GF(16) profile's 3.28 dB, 8-bit messages take back 1.06 dB
  and 0.89 dB is the channel index (`make accuracy-split`). No design change
  within the image layout came near the targets, and meeting them would need
  wider messages and larger tables, a change of the image layout that was
  not made.
- Layered jobs run the check-node lanes about 20% over edges / lanes (1.200
  x edges x layers / Mb on the default build and 1.400 on the 32-lane build,
  `top_targets`), because each layer waits for the last write of the one
  before it and so ends with its last row group leaving alone. The activity
  target is met and checked at the default flooding profile, where the
  requirements' throughput conditions put it. A layer start under the tail
  of the one before, allowed where its columns have no write pending, would
  bring the figure down and is not built.
- Layered images are designed only at 5-bit messages (the default and GF(16)
  rate-2/3 profiles) and for the GF(64) profile of the wide-field build. The
  GF(64) layered image was not scanned for its design points and has no FER
  curve (400 frames by hand: FER 0.015 at 11 dB, none lost at 12 dB). On the
  other builds, and in `top_layered`'s default code test on every build, the
  layered runs use flooding-designed tables with the layered schedule byte,
  which decode correctly but are not matched to the schedule.
- A few layered tests rest on timing that the ports do not show: the
  mid-layer abort lands at a random cycle of an eight-iteration decode, and
  the decision-ownership cases set up their waits by holding the result
  write. The model and its scalar self-check follow one reading of the
  specification, so only the agreement with the RTL checks that reading.
- The synthesis estimate with ideal clocks moves from run to run by more
  than 100 ps on paths that the RTL did not change (`make synth`). The
  encoder unpacker's group path went from +208.6 ps to -28.2 ps with a change
  to its bit count that left the unit's own netlist the same, and the
  unpacker now decides a cycle ahead whether a group is whole. The layout
  estimate also splits its budget at the boundary of each kept lane table
  copy, and there a check-node lane's CH2MSG address misses the share given
  to it by 0.9 ps, although the whole path meets the clock (`make synth`,
  whose results give these shares as the estimate's register slack of
  -0.897 ps; -10.278 ps in the run before, -28.15 ps on VN_B addresses two
  runs before that, and -22.30 ps in a run of the commit before the layered
  RTL, whose only change was new definitions). In the same way, the wide-field `kl_msgmem_perm` run alone
  gives the decision memory's write data 34.9 ps less than its share, on
  the layered write-back's rotation, while the unit meets the clock by
  +74 ps by the layout estimate (`make synth-wide`).
- The default build comes to 1.79 million cells against the plan's 1.3
  million, because each lane pair now holds its own copy of the tables
  (480,000 table flops in all), and the layered schedule's second edge
  memory copy is a flop RAM (30,800 flops), since its banks are below the
  macro size.
- The netlist decode check replays the ports of the RTL run, which the model
  checks, rather than running the cocotb test on the netlist, because the
  testbench's simulator interface is too slow on a netlist of this size. The
  full-size netlist is not simulated.
- The bound checkers check nothing before the logic's first reset edge,
  which every checker takes from `rtl/checkers/kl_chk_start.svh`. The reset
  register can power up high, so from a random start state the logic may run
  one edge from random state before its reset, as the interface
  specification allows.
- Planted fault M31 (the reset value of a job entry's abort flag) is waived,
  the second of the two waivers allowed: the value is never seen at the job
  queue's ports. A trial proof of equivalence at the entry's own ports
  reported it equivalent although the entry's output differs after reset,
  so the equivalence proofs of reset values are not trusted.
- The job queue sees the completion ring's room from indices two cycles
  old, so strict priority reacts to a `CPL_CONS` write two cycles late.
- The encoder sends fewer than four symbols a cycle when the circular buffer
  is shorter than about ten symbols, and the frontend of the 32-lane build
  initialises a channel half 16 symbols a cycle.
- The quiescing checker leaves out the job queue's own clock gates, found by
  instance path, because register writes and descriptor fetches open them
  while `STATUS.QUIET` reads 1.
- No legal profile has more than 5,632 edges (44 circulants at Z = 128), so no
  top-level test fills more than that of the 6,144 edges of the default build
  or the 12,288 of the 32-lane build.
- The coverage stage measures the unit tests only. A top-level build under
  coverage costs as much as every unit build together, and the unit tests
  reach every line, branch and cover point. Continuous assignments are not
  counted by the line coverage, and `c_table_load_cancel_profile` is reached
  in the decoder control's unit test only, because at the top level it needs
  messages of 5 bits or more (`dv/linecov/README.rst`).
- The RAM chip select checkers watch the select of each macro row in the
  wrapper, not each macro's own pin, so a wrong port connection on one macro
  is not seen by them. The RAM unit tests' data checks caught such a fault.
- The 32 cycles within which the interface specification has a ring that
  can fetch fetched come from a count of the block's fetch path (about 22
  cycles, `doc/verification.rst`), not from a proof, and the starvation
  watch of `top_ring_priority` checks them. Cycles in which a descriptor read
  lacks its last beat are not counted, so the watch would not see a stall of
  the block's own read buffer either. The read pacing tests see no such
  stall, because every reader takes each beat as it arrives.
- The testbench's record collector (`Ring.collect`) clears a ring's
  completion bit only when it will take the record of every job pending on
  the ring. A call with a count smaller than that leaves the bit set, and
  until a later call clears it the bit check cannot see a record that fails
  to set it.
- The elaboration checks search for races unit by unit, because the search
  over the whole block exceeds the checker's limit. Every clock gate sits
  inside one unit. The lane table copies are searched one copy alone with its
  tables as black boxes, and the flop RAM word store and the table are
  searched once each at their own defaults, not at every size used.
- The `drops_gf64` tables decode their punctured column only because the
  designer gives every symbol a letter of its own in their last phase, and
  they still lose about 0.25% to 1% of frames there at 11 to 14 dB, so
  `tables_check_punctured_drops_gf64` fails (1 of 40 frames at 14 dB, in
  `dv/known_failures.txt`). The designer's erased-column weighting, which
  lets `gf32`, `gf64` and `z16_gf64` decode their last parity column
  punctured with the tables of every phase, made `drops_gf64` worse,
  because its punctured column is never sent (`dv/tabdesign/README.rst`).
  In a run by hand of 400 seeded frames in the model, `z16_gf64` lost 1
  with that column punctured at 12 and at 30 dB, with wrong symbols in sent
  columns. The GF(32) and GF(64) images
  are designed with two refinement passes a phase and the best of three
  starts, where the smaller fields take six and ten, and the `gf64` tables
  cross FER 1e-2 at most about 9.6 dB behind sum-product (`make
  accuracy`).
- `BUILD` has no free field, so the field limit is read from `BUILD_GF`
  beside it. A block without that register reads 0 there.
- The wide-field build is synthesized unit by unit (`make synth-wide`),
  because the whole build, about 6.3 million cells, would need about 28 GB
  of memory in synthesis by an estimate from one copy's 4.5 GB, more than
  the machine has. A lane table copy (717,932 cells) misses the clock by 185
  ps by the layout estimate and by 154.2 ps with ideal clocks between its
  own ports, from a check-node lane's CN_CONV address to its data, because a
  unit run gives each port a fixed share of the period. In the block that
  path runs from registers of the check-node lane to registers of the same
  lane. The same target therefore also synthesizes the check-node and
  variable-node units with one copy serving lanes 0 and 1
  (`syn/kl_syn_lanes.v`). There every table lookup runs register to register
  as in the block, and CN_CONV meets the clock by +564.4 ps with ideal
  clocks. In that run the bank select and the table load broadcast drive one
  copy instead of eight, and the other lanes' lookups are ports with the
  usual budgets, so the bank select's +27 ps by the layout estimate is the
  figure most likely to shrink in the block. The wide-field build's timing therefore rests on
  partial runs, not on a synthesis of the whole.
