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
     - top ``registers``, ``resets``; unit ``regs_jobq_*``
     - every register read after reset, W1C and W1S bits, a protected
       register written while enabled, a read and a write presented in the
       first cycle after reset and taken at the second edge with ``rst_n``
       high (also after a reset of one edge, when presented through the
       whole reset, and after resets during a descriptor fetch, a sample
       read, a decode, a profile image load and, once HALT reached IDLE, a
       result write, each followed by jobs checked against the model), every
       valid and ready output of both ports low at each edge at which the
       logic is in reset, and in the units the reset value of every
       register, byte strobes, unmapped pages, set-up writes ignored while a
       disabled ring still has jobs and a reset that then drops them
   * - resets with an interrupt pending
     - top ``cut_short``
     - a reset of one edge and one of six edges while ``IRQ_STATUS`` bit 8
       is set and enabled, so ``irq`` is high, and resets of one edge with
       the bit set but not enabled and with it enabled but clear, each
       followed by ``irq`` low at every edge from the logic's first reset
       edge on, the reset values of ``IRQ_STATUS``, ``IRQ_ENABLE``,
       ``CTRL``, ``STATUS`` and ``PROFILE_STATUS``, a read or a write
       presented in the first cycle after reset, and a load and an encode
       checked against the model
   * - rings and ordering
     - top ``back_to_back``, ``ring_priority``; unit ``regs_jobq_*``
     - two rings ready at one fetch, completion ring full, four jobs in
       flight, records of one ring completing out of order in the units, a
       ring started from written ``DESC_CONS`` and ``CPL_PROD``, ring 3's
       records waiting behind its own 20-iteration decode while an encode of
       ring 0 is fetched and completed, ring 3 stopped at four jobs in flight
       behind a held decode while rings 0 and 1 complete encodes and a load,
       a load of a slot whose finished encode waits for ring order, ``BUSY``,
       the in-flight count and the locked ring registers while only a record
       remains, and four rings posting decodes, encodes and loads at random
       times into small completion rings that software frees at random
   * - profile loads
     - top ``profile_order``, ``generation_wrap``; unit ``regs_jobq_*``,
       ``profile_tbl_*``
     - load then decode on one slot, a load between decodes, loads on two
       rings for one slot, a decode on an invalid slot, one refused image per
       validation rule (in the unit test at four read latencies, with the
       beats asked for by a header refusal held to the bound of the
       interface specification), a held job after a refused load, profiles
       at the Z and C Z limits of the build, decodes after sixteen loads of
       another profile into one slot, a load that starts in the cycle a set
       broadcast of its own slot starts, with the broadcast cut short or
       whole (unit), schedule bytes 2 and 255 refused, the schedule of
       flooding and layered slots, and the column links of every row-order
       entry against a search of the image's column-order list, over random
       profiles with degree-2 and degree-3 columns and rows, columns and
       entries in random order (unit)
   * - decoding
     - top ``load_decode``, ``encode_decode``, ``random_codes``; unit
       ``cnp_*``, ``vnp_*``, ``msgmem_perm_*``, ``iter_ctl_*``
     - rows of degree 4 to 12, columns of degree 2 and 3, every label value,
       seeded random codes of every field the build takes,
       Z = 16 with shift 15, Z = 128, early stop, final check, iteration
       limit 1 and 32 (32 also at the top level against the model, on a code
       whose four phases start at iterations 1, 9, 17 and 25)
   * - layered schedule
     - top ``layered``, ``random_codes``; model self-test
     - the layered default profile on every build, flooding and layered jobs
       on one slot reloaded between them and on two resident slots (on one
       ring and on two), Z = 16 with shift 15, a degree-12 row with every
       label alpha^14 in GF(16), a punctured parity column, a third HARQ
       transmission, iteration limits 1, 2 and 32, success at iteration 2, a
       window of clean layers that closes across an iteration boundary, a
       window reset by a changed decision, schedule bytes 2 and 255 refused
       in version 3 images and ignored in version 2 images, and half of the
       random codes layered
   * - degree drops
     - top ``degree_drop``, ``random_codes``; unit ``iter_ctl_*``, ``cnp_*``
     - row degree 12 followed by 4, column degree 3 followed by 2, random
       row orders with drops
   * - table ping-pong
     - top ``phase_switch``; unit ``lane_tbl_*``, ``iter_ctl_*``
     - a phase switch on the last iteration while the next job's first
       phase loads, a load while a profile load is pending, an abort during
       a load, a profile load of the job's slot that cancels its table load
       in the unit, table loads ending while the images of other slots are
       read, a LOAD_PROFILE of a slot whose queued decode has its first
       phase in the idle bank, an ABORT swept across the first phase load of
       a queued decode while a LOAD_PROFILE of its slot waits on another
       ring, and in the unit a cancel or a busy slot in each cycle from the
       store's done to just after a set load ends, with the done apart from
       the last word and with it
   * - layer sequence
     - unit ``iter_ctl_*``
     - layers in row-order list order with the memory drained between them,
       the other-edge reads of iteration 1 in each case (neither, a only, b
       only, both), stop windows that close at the end of iteration 2 or
       across an iteration boundary, a window set back by a changed decision
       alone, layers whose syndrome alone is zero, limits 1, 2 and 32 with
       the final check, unknown lane results in iteration 1, next-phase
       loads from layer 0 of iteration 1 and after the first layer that is
       not clean, layers waiting for their sets, back-to-back layered jobs
       without loads, aborts within a layer, during a set wait and during
       the wait for the decision release, and layered and flooding jobs
       mixed with a slot changing schedule
   * - rate matching and HARQ
     - top ``rate_match``; unit ``frontend_*``, ``encoder_*``
     - S and P at the last three residues modulo ``LANES``, K0 near the end, E much larger than
       T, T = 1, T = 3 with E = 12, three symbols of one group in one bank,
       a fully punctured parity column, a third HARQ transmission, m = 3
       with E = 9 and 41, where the last beat holds fewer samples than a
       group
   * - HARQ order behind profile loads
     - top ``harq_order``
     - a decode with ``HARQ_IN`` posted on ring 1 while a decode of ring 0
       that writes the same buffer with ``HARQ_OUT`` is held by a slow
       reload of its slot, whose HARQ read must come after the write
       responses of the held decode's HARQ write and whose record and HARQ
       output must match the model, a decode without ``HARQ_IN`` and an
       encode that read their inputs before the held decode reads its
       samples, and an abort of ring 0 while its decode is held, after which
       the waiting decode reads the buffer only once the abort is taken and
       finds it as the first transmission left it
   * - output and CRC
     - unit ``output_basic``; top ``load_decode``, ``write_error_fields``
     - m = 2, 3 and 4, CRC-16 and CRC-24 passing and failing, a result that
       ends inside a byte, a write error, and at the top level the CRC
       fields of the record all 0 after a result write error of a
       converged, a failing and a not converged CRC decode
   * - CRC length rule
     - top ``crc_rule`` (GF(4) to GF(16) on the default build, GF(32) and
       GF(64) on the wide-field build)
     - DECODE on a CRC-16 and a CRC-24 profile of every field with K - S of
       1, the largest two values with (K - S) m ≤ L and the smallest two
       above it, the refused ones checked for ``DESC_INVALID`` with no
       sample read and no result written, the accepted ones passing,
       failing the CRC and not converged, with the CRC fields checked
       against the result, and an ENCODE at the largest refused K - S
   * - errors
     - top ``errors``, ``halts``; unit ``dma_*``, ``regs_jobq_*``,
       ``frontend_*``, ``encoder_random*``
     - SLVERR on samples, results, descriptors and completion records,
       SLVERR and DECERR on a HARQ buffer read, after which later
       transmissions combine with the last good buffer, abort with jobs in
       flight, HALT and IDLE, reset in mid-traffic, a record write error
       while the ring's next descriptor is fetched, a record write error of
       one ring and a descriptor fetch error of another swept into one
       cycle, a fetch error whose record write fails too, an abort of jobs
       that wait for dispatch or behind a load, an abort before a HARQ read,
       an encode aborted during its information read or failing its last
       information beat, followed by an encode of a smaller Z, a reset of
       one edge while an encode's done waits, ``HALT`` written while the
       block is idle, after reset and after a job, and written again while
       it is already set
   * - encodes cut short
     - top ``cut_short``
     - ABORT of an encode of a 2 x 6 GF(4) code at Z = 32 taken at each
       cycle from 4 to 20 after its information read request, and SLVERR
       and DECERR on the last information beat of an encode of that shape
       at Z = 64, each with the whole codeword, with K0 inside a column and
       with random S, P, K0 and E, then an encode of a 6 x 10 GF(4) code at
       Z = 16 queued behind it or posted after its record, with the
       ``ABORTED`` and ``DMA_READ_ERR`` records, the failed encode's
       transmission buffer left unwritten and every other transmission
       checked against the model
   * - resets of one edge
     - top ``reset_edges``
     - a reset of one edge timed so that the edge at which the logic is in
       reset meets a request of the image, sample, HARQ read, HARQ write and
       result clients, a frontend job and a decoded job left waiting, a bank
       selected in a pass, a variable-node output 0, the last edge of a row
       group with its syndrome, a VN_DEC lookup, a layered edge at the
       variable-node lanes, a layered check-node output, a layered step
       reading its b edge and a layer being selected, with every bound
       checker silent, then a load, a decode and an encode checked against
       the model
   * - aborts that meet other requests
     - top ``record_race``, ``entry_reuse``, ``races``
     - ABORT swept across the build and AW request of a completion record,
       ABORT during a job's field check while the next descriptor waits for
       its entry, ABORT during the fetch of a LOAD_PROFILE that its slot
       would not accept, first with a load pending and then also with a held
       job
   * - AXI write channel
     - top ``write_channel``; unit ``dma_axi_aw_waits_w``,
       ``dma_axi_w_first``
     - a memory that raises AWREADY only while WVALID is high, and in the
       unit one that takes a burst's whole data before its address
   * - AXI read channel
     - top ``read_pacing``, ``review_rates``; unit ``frontend_*``,
       ``encoder_*``, ``profile_tbl_load*``
     - sample, HARQ input and encoder information reads beside profile
       loads, encodes and decodes, with every beat taken in the cycle it
       arrives (``kl_dma_fetch_chk``, ``kl_profile_tbl_chk``), ``RREADY``
       high at the port while read bursts are open (``kl_dma_chk``) and no
       burst waiting more than 16 cycles for ``RREADY`` at the port
   * - dispatch and quiescing
     - top ``dispatch``, ``quiesce``
     - encodes and a profile load passing decodes that wait for the decoder,
       a decode passing long encodes, a decode behind two queued loads on one
       ring and on two, ``STATUS.QUIET`` and ``BUSY`` around the end of
       decodes, aborts, failed jobs, profile loads and a stop during a table
       load
   * - wide fields
     - top ``wide_fields`` (wide-field build)
     - load, encode and decode of a GF(32) and a GF(64) profile with every
       encoder output checked for H c = 0, a GF(4) and a GF(64) profile
       resident together with jobs alternating between them, Z = 16 with
       shift 15 at GF(64), rows of degree 12, 4 and 12 at GF(64) with every
       label of the first row alpha^62, a parity circulant in the puncture
       mask and P of at least Z at m = 5 and 6, the rate-matching corners of
       ``rate_match`` with 5-bit and 6-bit symbols, a third HARQ
       transmission at m = 6 while the memory holds back most R beats and
       a profile image and an encode are read beside it, CRC-16 and CRC-24
       over 5-bit and 6-bit symbols with results that end inside a byte
       (passing, failing and not converged), phase switches on the last
       iteration at GF(64) and GF(32) while the next job's sets load
   * - table sets
     - top ``wide_tables`` (wide-field build)
     - ABORT in the middle of a 288-word set load of a GF(64) decode, of its
       own ring (the next decode of the slot must match the model) and of
       another ring (the load goes on, so the decode matches the model and
       ``TABLE_LOADS`` ends as in a round without the abort), a Z = 16
       GF(64) decode that stops in the first check-node pass of phase 1
       while its variable-node set loads, with ``STATUS.QUIET`` read 16
       cycles after the record's write response and the next job on
       another profile checked against the model
   * - review cases of the table sets
     - top ``review_cases`` (the GF(64) tests on the wide-field build only)
     - behind a long decode, a next decode whose sample read or HARQ read
       fails and one whose ring is aborted during its fill, each on a slot
       of its own that then loads both sets at its first good decode, an
       ABORT late in a set load of one ring's decode that the next decode,
       of another ring, needs too (the load ends before the abort plus its
       word count, so it was not started again), four GF(64) profiles
       resident with decodes through all four phases and alternating between
       slots, then one slot loaded again with GF(4) and every slot decoded
       again, and the fill rate of a GF(64) decode with and without HARQ
       input, reported with no target
   * - layered review cases
     - top ``layered_review`` (default build)
     - a layered decode aborted, and one failing its sample read, while it
       waits behind a decode whose result write is held, with the next
       layered decode unable to run until the held decisions are read out
       (``CN_ACTIVE`` does not move) and then matching the model, phase
       starts 1, 3, 3, 4 with exactly six set loads for a decode into phase
       3, an iteration limit of 1 that loads no set of phase 1, the first
       decode of a slot counted in ``TABLE_WAIT``, the schedule byte read
       only in a version 3 image and versions 1 and 4 and schedule bytes 2
       and 255 refused within the read bound of a header refusal, and a
       layered decode behind a flooding decode of 64
       symbols that stops on a zero syndrome
   * - layered table sets
     - top ``layered_tables`` (the GF(64) case on the wide-field build only)
     - an all-zero codeword on a layered profile whose phase 2 starts at
       iteration 2, after a layered job of its slot and after a queued
       flooding job of another slot left zero decisions (OK at iteration 2
       and the set loads that the rules give), a layered decode that
       switches phase after a LOAD_PROFILE of its slot is accepted, running
       or queued behind another decode, with the decode after the load on
       the new tables or on a flooding image, a word whose only nonzero
       check is in the last layer's row on bring-up tables, so that phase 2
       at iteration 4 loads from the end of iteration 3 (``TABLE_WAIT``
       between 1 and 140 cycles, four set loads), ABORT in the middle of
       the layers of a default-size decode with a second job of the ring
       and a decode of another ring behind it, ABORT in the middle of set
       loads of a small code that waits at every phase (``TABLE_LOADS``
       counts the loads that ended before it in a reference round, and one
       more may end while a running job's steps drain), phase
       switches on the last iteration with the next job queued, layered and
       flooding slots mixed, and GF(64) layered decodes whose 576-word
       phases wait at every switch
   * - field limit and layout
     - top ``wide_refusals`` (every shipped build)
     - ``BUILD_GF``, m = 5 and 6 refused where ``GF_M_MAX`` is 4 and
       accepted, encoded and decoded on the wide-field build, m = 7 and
       m = 1 refused, images in the layout of every other shipped build
       and the build's own image with its message width or field limit
       byte changed refused, each refusal followed by a DECODE and an
       ENCODE that answer ``PROFILE_INVALID`` and its image beats read
       counted against the bound of a header refusal, then a good load and
       a decode
   * - targets
     - top ``targets``
     - latency at 20 iterations, throughput on back-to-back jobs, lane
       activity, table loads per job, the same figures of a GF(64)
       profile on the wide-field build, and of the default code with the
       layered schedule (reported, with lane activity against the edges of
       the layers run)

In ``review_cases`` every ``TABLE_LOADS`` count is checked against the load
rules of the interface specification, as ``klwide.SetBanks`` follows them:
two banks of each set, a set loaded only when no bank holds it, into the
bank that the running job no longer needs, and a variable-node set whose
pass never runs cancelled and not counted. When no job holds a bank, either
bank may take a load, and the check then accepts every count that the two
choices give. Only the first decode of a batch starts on an idle decoder,
because every later one runs longer than the fill of the decode behind it,
which is then handed over while it runs. The abort case needs the next
decode handed over before the abort, which the ports do not show, so the
abort comes at least 64 cycles after that decode's 16-symbol sample read.
At the default build the check-node set load ends sooner than that, and
only the variable-node set load is aborted there.

The four-cycle bound on a cancelled set load is not checked at the top
level. The job's end that starts it is not seen at the ports, a cancelled
load leaves ``TABLE_LOADS`` unchanged, and the activity counters count lane
datapaths rather than the table broadcast. ``STATUS.QUIET`` within 16 cycles
of the last record's write response is checked instead.

The random test of ``ring_priority`` also watches for starvation, from the
ports. We count a job as possibly active from the AR request of its
descriptor until its record's write response, or until every buffer it
writes has its write responses. A record counts as written at its write
response and as freed once our ``CPL_CONS`` write has completed. A ring may
fetch when it has posted work, fewer than four jobs in flight and room for
one more record than it has in flight, as in the fetch rule of the interface
specification. Each of our counts is at or above the block's own, so
whenever a ring may fetch by them and fewer than four jobs are possibly
active, the fetch rule holds in the block too. Strict priority only chooses
among the rings that may fetch, and a record waiting for its ring's order
holds no active place, so no job of another ring can hold the fetch back.

The interface specification gives no time within which the fetch follows.
The watch allows 32 cycles from the moment the rule holds in our counts, and
leaves out the cycles in which the memory holds the block back: an AR
request waiting for ``ARREADY``, eight read bursts outstanding, or a
descriptor read still waiting for its last beat. We count the block's fetch
path at about 22 cycles, and the 32 cycles give it some margin:

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - the write response or last read beat registered at the port
     - 1
   * - the job queue's reaction: a unit's done and its entry freed, the
       descriptor's acceptance and three settle cycles, or the room test's
       two register stages
     - 5
   * - the fetch request through the DMA split and the AR arbiter
     - 3
   * - four other read clients granted first, one AR every second cycle
     - 8
   * - the read outstanding count, which sees a burst's end a cycle late,
       once per other client
     - 4
   * - the AR handshake
     - 1
   * - total
     - 22

A descriptor read that waits for its last beat could also be held by the
block's own read buffer, and the watch would not see such a stall. Every
reader takes each beat as it arrives, so ``read_pacing`` sees none.

``read_pacing`` holds the readers of samples, HARQ input and encoder
information to the rule of the interface specification that the block asks
only for beats it can take, so ``RREADY`` stays high while read bursts are
outstanding. The memory answers every burst at once, and the test allows no
R beat to wait more than 16 cycles with ``RVALID`` high and ``RREADY`` low,
the bound of ``top_review_read_channel_m6``, and reports the longest wait.
Each reader is held to
taking every beat at once by its checker (``kl_dma_fetch_chk`` and
``kl_profile_tbl_chk``) and by the frontend and encoder unit testbenches, and
``a_rready_open`` in ``kl_dma_chk`` counts the R buffer from the R and
reader handshakes and requires ``RREADY`` high after every cycle in which the
buffer and the arriving beat come to fewer than four. It holds in every
cycle, also while the stand-in readers of the ``dma_axi`` unit testbench hold
beats back. Two copies of ``kl_dma`` with ``RREADY`` dropped, one a place
early and one after a held beat, each failed it in ``dma_axi``.
The waits are counted on each offered beat and, for each burst, from its AR
to its last beat, so a beat queued behind a slowly taken burst counts too.
On the default and 8-lane builds, eight back-to-back decodes with HARQ input
take turns on two 2 x 8 GF(4) codes at Z = 128 while another ring posts an
encode and a profile load as each fill begins (``top_read_pacing_harq``),
and twelve encodes of 768 GF(4) symbols run back to back beside decodes of
one iteration with HARQ input (``top_read_pacing_encodes``). On the
wide-field build six GF(64) decodes of a 4 x 12 code at Z = 128 with HARQ
input run beside a stream of GF(64) encodes (``top_read_pacing_gf64_m6``).
Each test checks from the AR requests and R handshakes that the competing
bursts came during the decodes' HARQ and sample reads, and reports the
longest waits by buffer.

``random_codes`` decodes seeded random codes instead of the hand-picked
profiles of the other files. Each run draws four codes, one for each slot,
with 2 to 8 rows, information columns of degree 2 or 3 and the staircase
parity. Row degrees 4 to 12 are dealt over the four codes so that every
degree occurs in the run, the rows are listed so that the degree drops, and
one code has a degree-4 row straight after a degree-12 row. Z is drawn from
what the build takes: 16 with an information shift of 15 first, then the
largest Z that fits, then mostly small ones. Shifts, labels, phase starts,
column order and CRC type are random, and the tables are those of the
designed case of each field, written into the random code's image. Every
code gets four jobs of its own (an iteration limit of 1 to 3, random
samples run to the limit, a codeword inside the field's Eb/N0 window and one
above it), and then six decodes alternate between the resident slots back
to back, so that check-node passes of different degrees follow each other.
At the end the run must have decoded every field of the run, every row
degree from 4 to 12 and, on builds of 16 lanes or fewer, a Z = 16 code with
shift 15, with at least two early stops, two unconverged decodes, two
decodes that ran to ``MAX_ITER``, five different iteration counts and three
changes of degree between consecutive jobs. The wide-field build runs GF(4)
to GF(16) and GF(32) with GF(64) as two runs, so that each stays near five
minutes.

In the same simulation, ``random_rate_matching`` draws four more small codes
(the smallest Z the build takes, one at twice that, two with masked columns)
and runs three rounds of nine draws, dealt over all four rings: one round
with AXI channel pauses of 0.5, one with read beats held up to 40 cycles
and write responses held 16 to 64, and one with both. The draws are
shortening with tail puncturing, repetition up to E = 3T, a tiny T of 1 to
3 with E up to 12T (and once E of 4,096 to 8,192), HARQ chains of three or
four transmissions in which the HARQ output of one is the HARQ input of the
next (two of them interleaved on one ring, some starting from a buffer of
random bytes), buffers across a 4 KB line, and encodes with rate matching
whose output is then decoded. Every job is checked against the model, every
intermediate HARQ buffer against the model's, and every HARQ read must come
after the write responses of the earlier writes of its chain. A draw fails
when it misses a case it was drawn for, and a round fails when an AXI
channel never stalled, no response was delayed or fewer than three rings had
jobs in flight at once.

``layered`` decodes layered profiles against the model, which runs the
layers bit for bit and keeps a trace of every layer (its syndrome, the
decisions it changed and the count of clean layers after it). The model's
layered decoder is checked in its self-test against a scalar layered decoder
written apart from it, over random tables with every case of iteration-1
availability (neither other edge, a only, b only, both), and every success
of designed tables on noisy codewords must satisfy H c = 0 in galois. The
stop-rule tests draw noisy codewords in the model until one shows the event
wanted (a success at iteration 2, a window that closes after layer 0 of a
later iteration, a layer with a zero syndrome that changes a decision while
the count is above 0), post that frame, and check from the model's trace
that the event happened. Where flooding and layered jobs share a run, the
test also checks in the model that the other schedule would have given at
least one job of each slot another record or result, so a block that ran a
slot's jobs in the wrong schedule would fail. ``random_codes`` makes half of its codes
layered, drawn from a generator of their own so that the codes stay those
of the flooding runs, and requires a layered early stop, a layered decode
run to ``MAX_ITER`` and two changes of schedule between consecutive jobs.

Builds
------

Every top-level file runs on the default build, except ``wide_fields``,
``wide_tables`` and the GF(64) tests of ``review_cases``, which need the
wide-field build. Each of them but ``review_rates``, ``read_pacing``,
``random_codes`` and ``layered_review`` runs there once more from a random
register state, and of ``layered`` the default profile and the earliest
success, where a layered job is the first after reset. The
``_rs`` runs in
``dv/tests.txt`` start every register of ``kl_top`` from a random two-state
value (``KL_RANDOM_STATE``), so logic that relies on a value it was never
reset to shows up as a mismatch with the model.

Every other shipped build runs every top-level file too, with six
exceptions. ``layered`` runs only its default-profile test there.
``cut_short`` does not run on l32, whose lanes take no code of Z = 16.
``wide_fields`` and ``wide_tables`` need the wide-field build,
and the narrow-field cases of ``review_cases`` and ``review_rates`` run on
the default build only, as does ``layered_review``, whose codes need 4,096
edges and Z = 16. ``read_pacing`` runs on the default, l8 and m6
builds, where the HARQ reader takes a beat every second cycle at 8 lanes and
GF(64) reads nearly a beat a cycle. ``targets`` measures the requirements' figures at the
default profile, which does not fit the 2,048 edges of l8 and m4, so it runs
on the default, l32 and m6 builds. The runner passes the build's parameters
to the testbench, and where a whole file would take too long on a large
build, ``COCOTB_TEST_FILTER`` splits it over two runs by test name. A test
whose designed image does not fit the build uses the same profile with Z
changed until it fits (a multiple of the lanes within the edges), and random
tables.

.. list-table::
   :header-rows: 1

   * - build
     - ``LANES``, ``EDGES``, ``MSG_W``
     - top-level files
   * - default
     - 16, 6,144, 5
     - every file but ``wide_fields`` and ``wide_tables``, and
       ``review_cases`` without its GF(64) tests, each of them but
       ``review_rates``, ``read_pacing``, ``random_codes`` and
       ``layered_review`` again from a random register state
   * - l8
     - 8, 2,048, 4
     - every file but ``targets``, ``wide_fields``, ``wide_tables``,
       ``review_cases``, ``review_rates`` and ``layered_review``
   * - m4
     - 16, 2,048, 4
     - every file but ``targets``, ``wide_fields``, ``wide_tables``,
       ``review_cases``, ``review_rates``, ``read_pacing`` and
       ``layered_review``
   * - m6
     - 16, 6,144, 6
     - every file but ``layered_review``, with ``crc_rule`` and
       ``review_rates`` at their GF(32)
       and GF(64) cases, and ``targets`` at the default profile and at
       GF(64)
   * - l32
     - 32, 12,288, 6
     - every file but ``wide_fields``, ``wide_tables``, ``review_cases``,
       ``review_rates``, ``read_pacing``, ``layered_review`` and
       ``cut_short``

``wide_refusals`` runs on every shipped build. The m6 build is the
wide-field build (``GF_M_MAX`` = 6), and every other build has
``GF_M_MAX`` = 4. The runner passes ``KL_GF_M_MAX`` with the other
parameters, and the GF(64) test of ``targets`` is skipped where it is 4.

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

On the wide-field build the same figures are measured for the table
designer's ``gf64`` profile (GF(64), Z = 128, 4 x 8) and reported with no
target: the latency at 20
iterations, the throughput of 24 back-to-back decodes at 11.25 dB
(``GF64_OPERATING_EBN0``, the lowest point of the 0.25 dB grid where the
model averages four iterations or fewer) with the model's mean iterations, ``CN_ACTIVE``, ``VN_ACTIVE`` and ``SYN_ACTIVE``
as multiples of edges times iterations, and the table loads per job. The
report names whether the tables were designed or random.

Mutants, proofs and coverage
----------------------------

``make mutants`` plants each of the one-line faults of
``dv/mutants/mutants.tsv`` (45 rows) in a copy of the RTL and runs the unit
test named for it. The faults are deliberate test bugs, drawn by
``dv/mutants/draw.py``, half in control logic: 30 in the first draw, and
later draws on the lines of later changes. A survivor needs a new test,
or an eqy proof that it cannot change behaviour (``equivalent.tsv``, proved
again in every run), or one of at most two waivers (``waivers.tsv``).

``make formal`` runs the SymbiYosys jobs of ``formal/`` on single units at
small parameters: success only with a zero syndrome (for a layered job, only
after Mb clean layers in a row, with layers in row order and each after the
one before has drained), exactly one completion per job in ring order, no lane reading a bank that is being loaded, the AXI
burst rules of the DMA, and FIFO order. ``formal/README.rst`` lists each
property, its engine and whether it is unbounded.

``make coverage`` runs the test list again under Verilator with line and
branch coverage and reports every RTL file against 90% of both, with the
exclusions in ``dv/linecov/exclusions.txt``, each with its reason. The same
run counts the cover points below and fails when one of them is never hit.
``dv/linecov/README.rst`` describes the run.

Cover points
------------

The cover points of the test plan are ``cover property`` statements and
covergroups in the bound modules ``rtl/checkers/kl_*_cov.sv``, listed in
``rtl/covers.f``. They are compiled into the coverage run only, because only
Verilator counts them. Every covergroup bin is named after its value, so the
report reads, for example, ``cg_rows.cp_degree.d12``. The cover
statements of the ordinary checkers (four in ``kl_regs_jobq_chk``, two
burst covers in ``kl_dma_chk``, three set load cancels in
``kl_iter_ctl_chk`` and the GF(32) and GF(64) encodes in
``kl_encoder_chk``) are counted too.

.. list-table::
   :header-rows: 1

   * - plan row
     - cover points
     - module
   * - registers
     - ``cg_read`` (every mapped global register and every ring register
       read), ``c_access_after_reset``, ``c_protected_write_enabled``,
       ``c_protected_write_in_flight``, ``c_abort_in_flight`` (ABORT is the
       W1S bit), ``c_size_halt``
     - ``kl_regs_jobq_cov``, ``kl_regs_jobq_ring_cov``
   * - rings and ordering
     - ``c_two_rings_ready`` (ring priority), ``c_cpl_ring_full``,
       ``c_four_in_flight``, ``c_ring_out_of_order``, ``c_record_waits`` (a
       record in a ring's store waits for an earlier job of the ring),
       ``c_store_full_one_active`` (four jobs in flight on a ring, one of
       them active), ``c_fetch_past_waiting_ring``
     - ``kl_regs_jobq_cov``, ``kl_regs_jobq_ring_cov``
   * - profile loads
     - ``c_held_job``, ``c_held_released_valid``, ``c_held_after_refused``,
       ``c_harq_in_waits_for_held`` (a checked decode with HARQ_IN at the
       decoder's head behind a held decode with HARQ_OUT),
       ``c_load_on_pending_slot`` (a LOAD_PROFILE waiting for a load of its
       slot from another ring), ``c_aborted_load_on_busy_slot``,
       ``cg_record.cp_status.profile_invalid``,
       ``c_refused_header``, ``c_refused_entry_range``,
       ``c_refused_row_list``, ``c_refused_column_order``,
       ``c_refused_column_list``, ``c_refused_degree``,
       ``c_load_waits_for_room`` (an image request held back until the load
       buffer has room), ``c_loaded_layered``, ``c_refused_schedule``,
       ``c_link_degree_2_*`` and ``c_link_degree_3_*`` (a column link with
       each of a and b before or after its entry in the row-order list)
     - ``kl_regs_jobq_cov``, ``kl_profile_tbl_cov``,
       ``kl_profile_tbl_check_cov``
   * - decoding
     - ``cg_rows`` (row degrees 4 to 12, m = 2, 3 and 4, labels 1 to 15),
       ``cg_columns`` (column degrees 2 and 3), ``c_z16_shift15``,
       ``c_z128``, ``c_z128_shift127``, ``c_row12_inverse_labels`` (a
       degree-12 row with every label alpha^(q-2)), ``c_early_stop``,
       ``c_final_check_converged``, ``c_final_check_not_converged``,
       ``c_limit_1``, ``c_limit_32``, ``c_max_iter_1``, ``c_max_iter_32``
     - ``kl_cnp_cov``, ``kl_vnp_cov``, ``kl_msgmem_perm_cov``,
       ``kl_iter_ctl_cov``, ``kl_regs_jobq_cov``
   * - layered schedule
     - ``c_layer_reads_neither``, ``c_layer_reads_a``, ``c_layer_reads_b``
       and ``c_layer_reads_both`` (each first-iteration case),
       ``c_window_across_iterations`` (a window of clean layers that closes
       in the next iteration), ``c_window_reset_by_change`` (a window reset
       by a changed decision alone), ``c_layer_set_wait``,
       ``c_layer_next_phase_at_layer_0`` (the L1 trigger), the read
       combinations of ``kl_msgmem_perm`` (``c_layer_read_*``,
       ``c_layer_both_rotated``, ``c_layer_both_buses``), the layered lane
       cases (``c_layered_a``, ``c_layered_b``, ``c_layered_both``,
       ``c_layered_back_to_back``, ``c_layered_vdec``,
       ``c_layered_changed``, ``c_layered_unchanged``,
       ``c_layered_first_pass_mix``) and ``cg_read.cp_global.table_wait``
     - ``kl_iter_ctl_chk``, ``kl_msgmem_perm_cov``, ``kl_vnp_cov``,
       ``kl_cnp_cov``, ``kl_regs_jobq_cov``
   * - degree drops
     - ``c_row_drop_12_4``, ``c_col_drop_3_2``
     - ``kl_cnp_cov``, ``kl_vnp_cov``
   * - table ping-pong
     - ``c_switch_last_iter_prefetch`` (a phase switch at the start of the
       last iteration, then the next job's first phase loads into the idle
       bank), ``c_table_load_during_profile_load``,
       ``c_table_load_cancel_profile``, ``c_table_load_cancel_abort``,
       ``c_abort_during_reload`` (an abort while a LOAD_PROFILE overwrites
       a valid slot), ``c_abort_during_load``
     - ``kl_iter_ctl_cov``, ``kl_profile_tbl_cov``
   * - rate matching and HARQ
     - ``cg_rate_match`` (S and P modulo ``LANES`` at ``LANES`` - 3,
       ``LANES`` - 2 and ``LANES`` - 1),
       ``c_k0_near_end``, ``c_e_much_larger`` (E at least 8 T), ``c_t_1``,
       ``c_t_3_e_12``, ``c_group_three_in_bank``, ``c_group_four_in_bank``,
       ``c_symbol_forwarded``, ``c_parity_column_masked`` (a parity
       circulant in the puncture mask), ``c_parity_column_tail`` (P of at
       least Z), ``c_harq_out_only``, ``c_harq_third`` (a HARQ_IN job on a
       buffer written by a job that had itself combined),
       ``c_group_second_cycle`` (a group that reaches past two run ends)
     - ``kl_frontend_cov``, ``kl_frontend_combine_cov``
   * - output and CRC
     - ``cg_result`` (m = 2, 3 and 4, CRC-16 and CRC-24 passing and failing),
       ``c_result_ends_in_byte``, ``c_result_write_error``,
       ``c_crc_full_beat``, ``c_crc_partial_last``, ``c_crc_back_to_back``
     - ``kl_output_cov``
   * - errors
     - ``cg_record.cp_status`` (every status code in a completion record),
       ``c_desc_fetch_error``, ``c_record_write_error``,
       ``c_record_dropped``, ``c_error_*`` (an error response to each of the
       nine DMA clients), ``c_sample_read_error``, ``c_harq_read_error``,
       ``c_harq_write_error``, ``c_abort_in_fill``, ``c_abort_in_decoder``,
       ``c_error_pass_through``, ``c_halt_in_flight``,
       ``c_idle_under_halt``, ``c_idle_irq``, ``c_halt_while_idle``,
       ``c_abort_with_waiting_records``,
       ``c_write_error_with_waiting_records``, ``c_halt_draining``,
       ``c_halt_idle``, ``c_reset_in_flight``
     - ``kl_regs_jobq_cov``, ``kl_regs_jobq_ring_cov``, ``kl_dma_cov``,
       ``kl_frontend_cov``, ``kl_iter_ctl_cov``
   * - table sets
     - ``c_cn_pass_waits``, ``c_vn_pass_waits`` (a pass waits for its set),
       ``c_vn_set_during_cn_pass``, ``c_table_load_cancel_job_end`` (a job
       ends while its variable-node set loads), ``c_abort_keeps_next_load``
       (an abort leaves a load for another ring's next job running),
       ``c_broadcast_check_node_set``, ``c_broadcast_variable_node_set``,
       ``c_unneeded_at_job_end``, ``c_unneeded_at_abort`` (no job needs the
       loading set any longer once a job has converged or has been aborted),
       ``c_unneeded_waiting_aborted`` (the waiting job's ring is aborted
       while its first set loads)
     - ``kl_iter_ctl_cov``, ``kl_profile_tbl_cov``, ``kl_iter_ctl_chk``
   * - wide fields (the wide-field unit tests only)
     - ``c_pass_m5``, ``c_pass_m6``, ``c_loaded_gf32``, ``c_loaded_gf64``,
       ``c_refused_version_1``, ``c_refused_m_above_limit``,
       ``c_refused_message_width``, ``c_refused_field_limit``,
       ``c_refused_label_gf32``, ``c_refused_label_gf64``,
       ``c_refused_ratio_gf32``, ``c_refused_ratio_gf64``, ``c_chain_gf32``,
       ``c_chain_gf64``, ``c_straddle_gf32``, ``c_straddle_gf64``,
       ``c_syndrome_gf32``, ``c_syndrome_gf64``, ``c_label_31_gf32``,
       ``c_label_63_gf64``, ``c_pack_gf32_crc``, ``c_pack_gf64_crc``,
       ``cover_encode_gf32``, ``cover_encode_gf64``
     - ``kl_iter_ctl_cov``, ``kl_profile_tbl_cov``, ``kl_frontend_cov``,
       ``kl_cnp_cov``, ``kl_output_cov``, ``kl_encoder_chk``

``c_table_load_cancel_profile`` is reached in the ``iter_ctl_sequence``
unit test. At the top level it needs a build with messages of 5 bits or
more, because a 4-bit phase load ends before an abort lets a profile load
start, and the coverage run measures unit tests only (``dv/linecov/README.rst``
names them).

The three ``c_unneeded_*`` points mark the cycle in which the bound checkers
start the four-cycle cancel bound of the interface specification. The
decoder control's checker decides itself which jobs need the loading set.
The current job needs every set of its slot and generation from the phase of
its present iteration to the phase of its iteration limit, until it is handed
to the output stage, also while it is being aborted. The waiting job needs
both sets of its first phase, unless it carries an error status or its ring
is being aborted.

Take the first cycle in which neither job needs the set as cycle 0. The
cancel must reach the lane tables by cycle 2, and two cycles after it the
lane tables must be quiet. So from cycle 4 on the store sends no word of the
load and reads no more of it, no lane pair copy writes one, and the bank is
neither tagged nor loading. The load never raises ``s_load_done``, which is
what ``TABLE_LOADS`` counts, unless it completes at the edge that ends cycle
0, and such a load stands and is counted. The top-level checker checks the
four cycles as a whole as well, and that ``TABLE_LOADS`` moves only two
cycles after a completed load. The RTL sends the cancel in cycle 1 at the
latest and is quiet one cycle later.
