Kladno-LDPC verification plan
=============================

The block is checked against one transaction-level reference model,
``klmodel`` in ``dv/model``, written from the interface specification by
people who did not read the RTL. The model decodes bit-exactly from the same
profile and table images as the hardware, so the top-level tests compare
every result byte, iteration count, syndrome weight and status code with it.
Expected values never come from the RTL.

Levels
------

Unit testbenches (``dv/unit``) are self-checking SystemVerilog testbenches.
Each carries a model of its unit written from the specification, a cycle
watchdog, and the unit's bound checker with concurrent assertions. Only the
hardest units get thorough ones: the check-node lane, the permutation
network, the frontend's rate de-matching and the job queue.

Top-level tests (``dv/tests``) run ``kl_top`` under cocotb with
cocotbext-axi: an AXI4-Lite master on the register port and an AXI RAM on
the memory port, both with random back-pressure. The ring driver posts
descriptors, and the completion checker requires every accepted job to
complete exactly once and in ring order.

Stimulus for decoding is seeded BPSK over AWGN with the 4-bit quantizer of
the table designer (``dv/tabdesign``). The table designer also produces the
profile and table images in ``dv/tests/cases``. galois checks H c = 0 for
every encoder output and for the model's syndromes. An FHT-based sum-product
decoder in ``dv/accuracy`` is the accuracy reference.

``make test`` runs every test listed in ``dv/tests.txt`` and prints one line
per test and a final count. Tests that fail today are listed with a reason in
``dv/known_failures.txt`` and in the README. They stay in the suite.

Test plan
---------

.. list-table::
   :header-rows: 1

   * - area
     - tests
     - cover points
   * - registers
     - top ``registers``; unit ``regs_jobq_*``
     - every register read after reset, W1C and W1S bits, a protected
       register written while enabled, an access in the first cycle after
       reset
   * - rings and ordering
     - top ``back_to_back``; unit ``regs_jobq_*``
     - two rings ready at one fetch, completion ring full, four jobs in
       flight, records of one ring completing out of order in the units
   * - profile loads
     - top ``profile_order``; unit ``regs_jobq_*``, ``profile_tbl_*``
     - load then decode on one slot, a load between decodes, loads on two
       rings for one slot, a decode on an invalid slot, one refused image per
       validation rule, a held job after a refused load, profiles at the Z
       and C Z limits of the build
   * - decoding
     - top ``load_decode``, ``encode_decode``; unit ``cnp_*``,
       ``vnp_*``, ``msgmem_perm_*``, ``iter_ctl_*``
     - rows of degree 4 to 12, columns of degree 2 and 3, every label value,
       Z = 16 with shift 15, Z = 128, early stop, final check, iteration
       limit 1 and 32
   * - degree drops
     - top ``degree_drop``; unit ``iter_ctl_*``, ``cnp_*``
     - row degree 12 followed by 4, column degree 3 followed by 2
   * - table ping-pong
     - top ``phase_switch``; unit ``lane_tbl_*``, ``iter_ctl_*``
     - a phase switch on the last iteration while the next job's first
       phase loads, a load while a profile load is pending, an abort during
       a load
   * - rate matching and HARQ
     - top ``rate_match``; unit ``frontend_*``, ``encoder_*``
     - S and P at the last three residues modulo ``LANES``, K0 near the end, E much larger than
       T, T = 1, T = 3 with E = 12, three symbols of one group in one bank,
       a fully punctured parity column, a third HARQ transmission
   * - output and CRC
     - unit ``output_basic``; top ``load_decode``
     - m = 2, 3 and 4, CRC-16 and CRC-24 passing and failing, a result that
       ends inside a byte, a write error
   * - errors
     - top ``errors``; unit ``dma_*``
     - SLVERR on samples, results, descriptors and completion records, abort
       with jobs in flight, HALT and IDLE, reset in mid-traffic
   * - targets
     - top ``targets``
     - latency at 20 iterations, throughput on back-to-back jobs, lane
       activity, table loads per job

Builds
------

Every top-level file runs on the default build, and once more from a random
register state. The ``_rs`` runs in ``dv/tests.txt`` start every register of
``kl_top`` from a random two-state value (``KL_RANDOM_STATE``), so logic that
relies on a value it was never reset to shows up as a mismatch with the model.

The other shipped builds run the files below. The runner passes the build's
parameters to the testbench, and where a whole file would take too long on a
large build, ``COCOTB_TEST_FILTER`` picks its tests by name. A test whose
designed image does not fit the build uses the same profile with Z reduced
until it fits, and random tables.

.. list-table::
   :header-rows: 1

   * - build
     - ``LANES``, ``EDGES``, ``MSG_W``
     - top-level tests
   * - default
     - 16, 6,144, 5
     - every file, and every file from a random register state
   * - l8
     - 8, 2,048, 4
     - every file except ``targets``
   * - m4
     - 16, 2,048, 4
     - every file except ``targets``
   * - m6
     - 16, 6,144, 6
     - ``registers`` (reset values, access types, first-cycle access),
       ``load_decode``, ``encode_decode``, ``rate_match`` (puncture mask,
       HARQ, invalid fields), ``errors`` (read and write errors, HALT and
       resume), ``phase_switch``
   * - l32
     - 32, 12,288, 6
     - ``registers`` (as on m6), ``profile_order`` (build limits),
       ``load_decode`` (designed tables, converging), ``encode_decode``
       (GF(16)), ``rate_match`` (shortening and puncturing, HARQ, invalid
       fields), ``errors`` (read errors, completion write error, abort),
       ``degree_drop``, ``phase_switch``

Profiles that a build must refuse are loaded as refusals and checked for
``PROFILE_REFUSED``, followed by jobs on the slot that must complete with
``PROFILE_INVALID``. ``profile_order`` loads profiles with Z = 16, 48 and
112, with 16 and 17 circulants at Z = 128, and the default and ``z16``
profiles on every build that runs it. The 32-lane build must refuse every Z
that is not a multiple of 32, and the 2,048-edge builds every C Z above
2,048. On the 32-lane build ``degree_drop`` also loads its Z = 16 profile as
a refusal.

Note that no legal profile has more than 5,632 edges (44 circulants at
Z = 128, with 12 circulants a row at most), so no top-level test fills more
than 5,632 of the 6,144 edges of the default build or of the 12,288 edges of
the l32 build.

Targets
-------

The ``targets`` test measures, at the default profile, the latency from
descriptor fetch to completion at 20 iterations, the throughput of
back-to-back decodes at the Eb/N0 where the model averages at most four
iterations, the activity counters against 1.05 times edges times iterations,
and the table loads per job. Each figure is printed with the make target that
measured it, and the README copies them.

Mutants, proofs and coverage
----------------------------

``make mutants`` plants each of the 30 one-line faults of
``dv/mutants/mutants.tsv`` in a copy of the RTL and runs the unit test named
for it. The faults are deliberate test bugs, drawn once by
``dv/mutants/draw.py``, half in control logic. A survivor needs a new test,
or an eqy proof that it cannot change behaviour (``equivalent.tsv``, proved
again in every run), or one of at most two waivers (``waivers.tsv``).

``make formal`` runs the SymbiYosys jobs of ``formal/`` on single units at
small parameters: success only with a zero syndrome, exactly one completion
per job in ring order, no lane reading a bank that is being loaded, the AXI
burst rules of the DMA, and FIFO order. ``formal/README.rst`` lists each
property, its engine and whether it is unbounded.

``make coverage`` runs the test list again under Verilator with line and
branch coverage and reports every RTL file against 90% of both, with the
exclusions in ``dv/linecov/exclusions.txt``, each with its reason.
