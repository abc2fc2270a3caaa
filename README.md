# Kladno-LDPC

Kladno-LDPC is a non-binary LDPC codec subsystem for quasi-cyclic codes over
GF(4), GF(8) and GF(16) with up to 2,048 symbols. Its decoder replaces every
node operation with lookup tables designed by the information bottleneck
method and passes 5-bit messages between 16 lanes. Software posts decode,
encode and profile-load jobs as descriptors on four rings in memory, and the
block moves all data over one AXI4 master. The RTL is Verilog-2005 with bound
SystemVerilog checkers, written for ASAP7 at 384 MHz.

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
 | 2 banks     |------------------------------------------->| 16 lanes each       |
 +-------------+        table lookups       | job           +---------------------+
                                            v
                                      +-----------+
                                      | kl_output |--> result, completion
                                      +-----------+
```

## Features

- AXI4-Lite register port, four descriptor rings with strict priority,
  per-ring in-order completion records, interrupt, ring abort, and a HALT
  control that drains every burst before the block is reset alone.
- AXI4 128-bit master with eight read and eight write bursts outstanding, one
  ID per client, bursts split at 4 KB, and SLVERR or DECERR returned as a job
  status.
- Four resident profiles, each validated on load (structure, ranges, cyclic
  staircase parity and its label ratio), with four iteration phases of tables
  in a 64 KB store on SRAM macros.
- Frontend with chained two-input channel tables at four symbols a cycle,
  shortening, column and tail puncturing, a circular buffer with repetition,
  HARQ combining and a ping-pong channel memory.
- Encoder with partial syndromes through the wrap-and-rotate access, a cyclic
  staircase solve and rate-matched output.
- Lookup-table decoder with 16 serial check-node lanes (forward and backward
  chains, two row groups overlapped), 16 variable-node lanes, a
  wrap-and-rotate edge memory, table banks that load the next phase while the
  current one runs, early stop on a zero syndrome and a final check.
- Result packing with a CRC-16 or CRC-24 check, and lane activity counters.

The interface is specified in `doc/interface.rst`, the microarchitecture in
`doc/architecture.rst`, the design review in `doc/design_review.rst` and the
test plan in `doc/verification.rst`. Software sees the block through
`sw/kl_regs.h`.

## Build and test

```
make test      # unit and top-level tests (the CI test command)
make lint      # Verilator -Wall and slang on every shipped build
make elab      # elaboration with the chip rules: no latch, loop, undriven or multiply driven net
make mutants   # deliberate one-line faults, each against its test
make formal    # SymbiYosys proofs at small sizes
make coverage  # line and branch coverage under Verilator, outside CI for now
make synth     # full-size synthesis and timing, outside CI
make pnr       # layout of the reduced build and equivalence of the routed netlist, outside CI
make accuracy  # frame error rates of the table decoder against sum-product, outside CI
```

`.ci/run` installs what the checks need and runs `make test`, `make lint`,
`make elab`, `make mutants` and `make formal`. The tools that run each step, and their
versions, are listed in `tools/README.rst`. Build parameters select the
shipped builds in `rtl/build_*.f`: the default (16 lanes, 6,144 edges, 5-bit
messages) and test builds with 8 and 32 lanes, 2,048 and 12,288 edges, and 4-
and 6-bit messages.

The phase table store and the table load time follow the message width:

| message width | phase image | table store | load of one phase |
|---|---|---|---|
| 4 bits | 37 words of 256 bits | 32 KB | 37 cycles |
| 5 bits (default) | 118 words | 64 KB | 118 cycles |
| 6 bits | 402 words | 256 KB | 402 cycles |

## Measured results

| figure | result | target | measured by |
|---|---|---|---|
| latency, descriptor fetch to completion, 20 iterations, default profile | 14,843 cycles | at most 18,500 | `make test` (`top_targets`) |
| throughput, back-to-back decodes at the Eb/N0 where the model averages four iterations or fewer | 392 Mb/s at 384 MHz (6.00 dB, 3.50 iterations a job) | at least 150 Mb/s | `make test` (`top_targets`) |
| check-node lane activity | 1.031 x edges x iterations | at most 1.05 | `make test` (`top_targets`) |
| variable-node lane activity | 1.009 x edges x iterations | at most 1.05 | `make test` (`top_targets`) |
| table loads per job in steady state | 0 | 0 | `make test` (`top_targets`) |
| cells at the default build | 1,336,974 | | `make synth` |
| worst setup slack at the slow corner, 2.60 ns | +36 ps (layout estimate), +69 ps (ideal clocks) | 0 or more | `make synth` |
| layout of the reduced build (8 lanes, 2,048 edges, 4-bit messages) | every net routed, no router violation, 49.9% utilisation | routed and clean | `make pnr` |
| setup and hold slack of that layout, 2.60 ns | WC +183 / +61 ps, BC +644 / +10 ps | 0 or more | `make pnr` |
| routed netlist against the RTL | equivalent | equivalent | `make pnr` |
| planted faults | 27 killed, 2 proved equivalent, 1 waived, of 30 | all killed, proved or waived (at most 2) | `make mutants` |

Accuracy of the table decoder (reference model with the designed tables, 20
iterations, at least 50 frame errors a point) against double-precision
sum-product decoding of the same 4-bit samples, as Eb/N0 at FER 1e-2:

| profile | message width | sum-product | tables | gap | target | measured by |
|---|---|---|---|---|---|---|
| default, GF(4) rate 1/2 | 5 bits | 1.72 dB | 2.89 dB | 1.17 dB | at most 0.4 dB, missed | `make accuracy` |
| GF(16) rate 2/3 | 5 bits | 2.21 dB | 5.52 dB | 3.32 dB | at most 0.8 dB, missed | `make accuracy` |
| default | 6 bits | 1.72 dB | 2.59 dB | 0.87 dB | | `make accuracy` |
| GF(16) rate 2/3 | 6 bits | 2.21 dB | 5.18 dB | 2.98 dB | | `make accuracy` |

`dv/accuracy/README.rst` has the curves, the gap to unquantized sum-product
and what was tried.

## Known issues

Each line is a known weakness, with its reason. None of them fails CI.

- Accuracy targets missed after two design attempts: the default profile is
  1.17 dB from sum-product at FER 1e-2 (target 0.4 dB) and the GF(16) rate-2/3
  profile 3.32 dB (target 0.8 dB), at 5-bit messages (`make accuracy`). The
  loss sits in the 32-letter message alphabet: in the model, 128- and
  256-letter messages come within about 0.5 dB.
- The layout of the reduced build needs about 279,000 hold buffers (30% of
  its cells), mostly on short register-to-register loops in the flop tables
  under the 50 ps clock uncertainty (`make pnr`).
- The ready outputs of the register port depend on `rst_n` through logic
  only, with no register. They meet timing, with the smallest setup margin of
  the first layout run.
- Dispatch uses one set of job fields for all units, so a job waiting for a
  busy unit holds back jobs for the other units until it is taken.
- The encoder sends fewer than four symbols a cycle when the circular buffer
  is shorter than about ten symbols, and the frontend of the 32-lane build
  initialises a channel half 16 symbols a cycle.
- Top-level tests run on the default build and on the 8-lane build. The
  32-lane, 4-bit and 6-bit builds are covered by unit tests and lint only.
- Two request races have no top-level test: ABORT written while a record of
  that ring is being written, and DESC_PROD written during a descriptor fetch.
  The job queue unit test covers an abort during a fetch.
- Only three top-level tests also run from a random register state.
- Line and branch coverage is not yet a CI stage, because `make coverage`
  fails. Its last full run reached 100% of lines and 99.4% of branches over
  the RTL after the listed exclusions, but `kl_encoder_pack.v` stays at 88.9%
  of its branches, below the 90% target, and eleven unit tests failed under
  Verilator on testbench code that has been fixed since without a new
  coverage run.
- Some proven properties are not yet also written as concurrent assertions
  in the unit checkers: the syndrome and weight rules of `kl_iter_ctl`, the
  status rules of `kl_output`, the ordering rules of `kl_regs_jobq`, the W
  beat rules of `kl_dma` and the FIFO data order. `formal/README.rst` lists
  which checker assertions already match a proof.
