Kladno-LDPC microarchitecture
=============================

The block is twelve units on one clock. ``kl_regs_jobq`` fetches descriptors
and dispatches jobs, ``kl_dma`` owns the AXI4 master, ``kl_profile_tbl``
holds the profiles and the table store, and the decode pipeline runs
``kl_frontend``, the decoder core (``kl_iter_ctl``, ``kl_msgmem_perm``,
``kl_lane_tbl``, ``kl_cnp``, ``kl_vnp``) and ``kl_output`` in job order.
``kl_encoder`` runs encode jobs beside it. ``kl_top`` is wiring only.

::

           s_axil                                        m_axi
             |                                             |
     +--------------+  desc, cpl   +---------+  9 clients  |
 irq-| kl_regs_jobq |------------->| kl_dma  |<------------+
     +--------------+              +---------+
       | load | enc | dec            ^  ^  ^  ^
       v      v     v                |  |  |  |
 +-------------+ +------------+ +-------------+   ch. memory   +----------------+
 |kl_profile_tbl| | kl_encoder | | kl_frontend |--------------->| kl_msgmem_perm |
 +-------------+ +------------+ +-------------+  (ping-pong)   +----------------+
   |  lists, tables                   | job               step ^   | lane buses
   |                                  v                        |   v
   |  256b broadcast  +-------------+  +-------------+  +---------------------+
   +----------------->| kl_lane_tbl |<-| kl_iter_ctl |  | kl_cnp x LANES      |
                      | 2 banks     |--| passes      |  | kl_vnp x LANES      |
                      +-------------+  +-------------+  +---------------------+
                                             | job         lookups to kl_lane_tbl
                                             v
                                       +-----------+
                                       | kl_output |---> result, completion
                                       +-----------+

Shared definitions
------------------

``rtl/kl_defs.vh`` holds the fixed widths, limits, opcodes, status codes and
DMA client numbers as macros, and ``rtl/kl_params.vh`` the localparams that
follow from ``LANES``, ``EDGES``, ``MSG_W`` and ``GF_M_MAX`` (symbol and
label widths, table sizes and offsets, memory depths). Every unit includes both.

Reset
-----

``rst_n`` is synchronous. ``kl_top`` registers it once in ``kl_reset_reg``,
and every unit takes that registered copy (``unit_rst_n``) as its own
``rst_n``. The port itself reaches only this register and the valid and ready
flops of the two AXI ports, which ``kl_regs_jobq_axil`` and ``kl_dma`` take as
``bus_rst_n``. Those flops clear at the first edge at which ``rst_n`` is
sampled low, one edge ahead of the logic, so no valid or ready is high at an
edge at which the logic resets. No output depends on the ``rst_n`` port
through logic, and the registered reset reaches the whole block, whose fan-out
the layout buffers.

.. list-table::
   :header-rows: 1

   * - unit
     - flops cleared by ``bus_rst_n``
   * - ``kl_regs_jobq_axil``
     - AWREADY, WREADY, ARREADY, BVALID, RVALID
   * - ``kl_dma``
     - ARVALID, AWVALID, WVALID, RREADY, BREADY

As an example, let ``rst_n`` be sampled low at edge 1 only. At edge 1 both
ports still work as before, and a transfer may complete there. Between edges
1 and 2 every valid and ready is low. Edge 2 resets the logic, and from the
cycle after it the readies of the register port, RREADY and BREADY are high.
A register read presented in the cycle after ``rst_n`` rises is therefore
taken at edge 3.

Each ready and valid flop of ``kl_regs_jobq_axil`` is loaded with the value
its channel state will have after the edge, so outside reset it always agrees
with that state. In ``kl_dma`` the three valid flops are the channel state
itself. Clearing them one edge early lets the unit issue a burst or load a W
beat in the cycle before its reset, but everything that touches (splitters,
arbiters, counters, queues and the client that gave the beat) is reset at
the next edge, and the address and data flops are not read while their valid
is low.

Internal interfaces
-------------------

DMA clients
~~~~~~~~~~~

Each client has its own AXI ID (read clients 0 to 4, write clients 0 to 3 in
``kl_defs.vh``). A read request gives a 16-byte aligned address and a length
in beats. The DMA splits it into bursts of at most 16 beats that do not cross
4 KB and returns exactly that many beats to the client in order, with
``rdata_last`` on the final beat of the request and ``rdata_err`` on every
beat whose response was SLVERR or DECERR. A client may have several requests
outstanding and gets their data in request order. ``rdata`` and its flags
are shared by all read clients, and ``rdata_valid`` names the client.

A client must take every beat in the cycle it arrives, because a waiting
beat stops the R channel for every client. The descriptor fetch and the
profile loader ask only for what they can hold, and the frontend and the
encoder read through ``kl_dma_fetch``, which asks for at most 32 beats at a
time and only when its window has room for all of them.

Read fetch units
~~~~~~~~~~~~~~~~

A ``kl_dma_fetch`` unit counts each beat from its request until the reader
takes it, and it issues a request only while that count leaves room for the
whole request within ``DEPTH`` places. The beats wait in a read-ahead buffer
of ``DEPTH`` words (``kl_dma_read_buffer``), a one-read one-write RAM read
ahead into a two-entry FIFO, and a beat passes straight through while the
buffer is empty. The profile loader uses the same buffer without the
pass-through, so that its table words always leave from flops.

We size each unit from its reader's rate r, in beats a cycle, and the read
latency L that it must cover. The DMA keeps at most eight bursts of 16 beats
outstanding, so the shared channel itself covers no more than L = 128 cycles
at a beat a cycle, and no reader needs more. A reader keeps its rate when
r L beats are in flight besides the request that waits for room, which gives
``DEPTH`` = 32 + r L rounded up to a power of two. A reader whose longest
read is shorter than that gets a buffer that holds the read whole, and then
every request goes out at once whatever the latency.

.. list-table::
   :header-rows: 1

   * - unit
     - reader's rate r
     - longest read
     - ``DEPTH``
     - buffer at the default build
   * - samples (``u_smp_fetch``)
     - 4 symbols of m 4-bit samples a cycle, m / 8 (1/2 at m = 4, 3/4 at
       m = 6)
     - E m / 32 beats, no bound
     - 128 (32 + 64 at m = 4, 32 + 96 at m = 6)
     - 2 ``fakeregfile_128x64``
   * - HARQ bytes (``u_hrd_fetch``)
     - ``LANES`` / 16 (a beat holds 16 symbols), at most 1
     - N / 16, at most 128 beats
     - 128, with no buffer at 16 lanes or more
     - none
   * - information (``u_info_fetch``)
     - ``LANES`` m / 128
     - (2,048 - 32) m / 128 (63 beats at m = 4, 95 at m = 6)
     - 64 where ``GF_M_MAX`` = 4, 128 where it is 6
     - 2 ``fakeregfile_64x64``

At 16 lanes or more the HARQ reader writes a whole beat into the half every
cycle and is always ready, so its beats never wait. That unit is built
without a buffer (``BUFFER`` = 0), and its window of 128 beats only bounds
what it has outstanding, which is still a whole HARQ buffer. At 8 lanes it
takes a beat every second cycle and keeps a 128-word buffer (32 + 64). The
buffers are chosen by the RAM wrapper's rule, so the three units of the
default build have four register file macros where they had six, two of
them at 64 words rather than 128.

A write request gives an address and a length in beats. The client then
supplies exactly that many beats on its ``wdata``/``wstrb`` port, in request
order, and must not make them wait on any read. ``wdone_valid`` pulses once
per request after the write responses of all its bursts have returned, with
the shared ``wdone_err`` high if any of them was an error. W beats follow
the order of the AW requests across all clients.

While ``halt`` is high the DMA issues no new AR or AW, finishes every burst
already issued, and raises ``idle`` once no burst is outstanding.

Jobs
~~~~

``kl_regs_jobq`` keeps four job entries, one for each active job, and the
entry number is the job tag. Dispatch is one set of shared fields with a valid/ready pair per unit.
A unit's ready, once high, must stay high until the unit takes a job (every
unit's ready is its idle state). ``kl_regs_jobq`` raises a unit's valid only
when that unit was ready in the cycle before and was not taking a job then,
so the job is taken in the cycle it is offered and the shared fields are free
for the next job. When several units are ready, the decoder goes first, then
the encoder, then the profile unit, so a free unit with a checked job waiting
gets it within three cycles while HALT is clear. Each unit returns a
completion with the tag on its own valid/ready port.
When a job's outcome is known, its record fields move from the entry into
its ring's record store and the entry is free again. Each ring has a store of
four records, addressed by the low two bits of the job's acceptance count in
its ring, so a record finds its place whatever order the units finish in, and
the records leave the store in acceptance order. The count advances only
when a descriptor is accepted, never when a fetch is dropped, and it is not
reset while the ring has a job in flight, so the store slots of a ring's
jobs in flight are always distinct. The count of jobs in flight runs from
acceptance until the record is written or dropped. A ring has at most four
jobs in flight, so its store never overflows, and records waiting for ring
order never hold an entry that another ring could use. The completion ring
room that each fetch requires covers every job in flight, so the record
writer never waits for room.

The record writer overrides the status with ``ABORTED`` for every record it
builds while the ring's ``ABORTING`` flag is set. The flag is set by the
``ABORT`` write and stays set until the last job that was in flight then has
its record written, and meanwhile the ring accepts no job but one whose fetch
was already in flight, which is aborted too. A record that waits in the store
when the abort arrives is therefore written as ``ABORTED``. After a record
write error the ring halts, and every record of the ring still in the store
or still to come is dropped and counted. The circular buffer length T is
computed by ``kl_regs_jobq_check`` before dispatch.

Decode jobs flow from ``kl_frontend`` (``fe_job_*``, with the channel half
and a status that is ``OK`` or the error that ended the fill) to
``kl_iter_ctl`` and then (``out_job_*``) to ``kl_output``. A job with an
error status passes through without decoding so that completions stay in
order. ``kl_iter_ctl`` pulses ``ch_release`` when it no longer reads the
half, and ``kl_output`` pulses ``dec_release`` when it has read the decision
memory, before which the next job's first variable-node pass must not start.

Profiles and tables
~~~~~~~~~~~~~~~~~~~

``kl_profile_tbl`` exposes every slot's scalar fields as flat buses, and
two combinational list ports. A list port takes a slot and an index and
returns the row-order entry at that index, with first, last and degree
flags precomputed at load time (field positions in ``kl_defs.vh``). Port A,
used by the decoder, also returns the column-order entry at that index.
Port B serves the encoder, which walks the row-order list only. ``prof_busy`` is high for a slot while
a load is overwriting it. Every copy of a slot's tables (lane banks, the
frontend's working tables and the decoder's list copy) is tagged with slot
and generation, and a copy is dropped when its slot becomes busy. The
generation is four bits and repeats after sixteen loads, so the tag alone
would not tell an old copy from a new one.

A phase image is broadcast at one 256-bit word a cycle with its word index,
followed by ``tl_done``. The frontend image uses its own port and store.

Decoder core
~~~~~~~~~~~~

``kl_iter_ctl`` issues steps, one circulant and one group of ``LANES``
consecutive rows (check-node pass) or columns (variable-node pass) each.
``kl_msgmem_perm`` reads the edge memory, channel memory and decision
memory for a step, rotates the words into lane order and presents one step
a cycle to the lanes. The lanes never stall. Each output carries its edge
number and a group bit, which ``kl_msgmem_perm`` uses to find the write
address recorded at read time.

.. list-table:: Check-node lane bus (``cn_in_*`` to ``kl_cnp``)
   :header-rows: 1

   * - signal
     - meaning
   * - ``valid``
     - one edge for every lane this cycle
   * - ``first_pass``
     - ``msg`` holds channel indices, pass them through ``CH2MSG``
   * - ``table_en``
     - run the table datapath (low in the final check)
   * - ``syn_en``
     - accumulate the syndrome from ``dec`` and ``label``
   * - ``node_start``, ``node_end``
     - first and last arriving edge of a row group. Edges arrive in reverse
       edge order, so ``node_start`` comes with edge d - 1 and ``node_end``
       with edge 0
   * - ``edge``, ``degree``
     - edge number k and row degree d
   * - ``group``
     - toggles from one row group to the next
   * - ``label``
     - the circulant's label, the same for every lane
   * - ``msg``
     - per lane, a variable-to-check message or a channel index
   * - ``dec``
     - per lane, the decision of the edge's symbol

The lane returns ``cn_out_msg`` for edges 0 to d - 1 in that order, with
``cn_out_edge`` and ``cn_out_group``, and one ``cn_syn_valid`` per row group
with a nonzero flag per lane. The variable-node lane bus is the same idea in
column order, with ``vn_in_ch`` carrying the symbol's channel index on every
edge, outputs ``vn_out_*`` in edge order and one ``vn_dec_*`` per column
group. A lane holds at most two nodes, so ``kl_iter_ctl`` inserts d - d'
bubbles where the degree drops from d to d'.

Units as built
--------------

``kl_regs_jobq``
~~~~~~~~~~~~~~~~

The register port (``kl_regs_jobq_axil``) takes one read and one write at a
time, with AW and W in either order, and is ready in the first cycle after
the logic leaves reset (see Reset). Each ring has its own register block and fetch rule
(``kl_regs_jobq_ring``). Descriptors are fetched as one two-beat read. A
fetched job takes one of four entries (``kl_regs_jobq_entry``), and the entry
number is its tag. The field checks and the circular buffer length T run in
``kl_regs_jobq_check``, one base column a cycle, so a job reaches dispatch
about 24 cycles after its descriptor arrives. An entry takes a check result
only if the check was started for its current job. An abort can free an
entry during its check, and a job fetched into it before the check ends
then waits for a check of its own. A LOAD_PROFILE skips the
checks and is ready from its acceptance, so its slot's load-pending flag is
set from then on, and a decode or encode on that slot accepted later is held
until the load completes or fails, even while the load still waits for a busy
profile unit. A LOAD_PROFILE whose slot
already has a pending load or a held job is dropped after the fetch without
advancing the consumer index, and its ring fetches again once the slot is
free. If its ring is aborted while the descriptor is being fetched, it is
accepted instead, completes with ``ABORTED`` and leaves the slot as it was.
A LOAD_PROFILE waits only for earlier jobs on its slot that are still
active. Jobs that are no longer active wait for their records in the ring's
record store (``kl_regs_jobq_record``), which also writes the records. One
completion record write is in flight at a time, and a round-robin arbiter
(``kl_rr_arb``) picks a ring whose next record in acceptance order is in its
store. The descriptor fetch and acceptance sit in ``kl_regs_jobq_fetch``.

An entry whose job's outcome is known is done for one cycle, in which its
record fields (cookie, opcode, index, status, iterations, syndrome weight,
CRC and its flags) are written into the store slot named by the ring and
the two-bit acceptance count that the entry took at acceptance. The entry
is free in the next cycle. Several entries can move in one cycle, but never
into the same slot, since a ring's jobs in flight have distinct counts. Each
ring counts its accepted jobs and its written or dropped records in three
bits, and their difference is the ring's number of jobs in flight. The
writer builds a record from the store in one cycle and samples the ring's
``ABORTING`` flag then, so the timing of the record write against an
``ABORT`` write is the same as when records were built from the entries.
For example, ring 3 with a long decode and three finished encodes holds one
entry and three store slots, and the other three entries stay free for the
other rings.

Dispatch looks at the oldest waiting job of each unit, taken from the age
matrix of the entries. A unit may get a job when that job is checked, the
unit is ready and is not taking a job in the same cycle, and, for a profile
load, no earlier job on its slot is still active. Held jobs are not waiting
jobs, so later jobs pass them, except that a decode with HARQ_IN does not go
while an earlier decode with HARQ_OUT is held. That decode stays the
decoder's oldest waiting job, so the decodes behind it wait too, until the
held decode is released by the load's end or aborted. One job is launched a
cycle into the shared dispatch register, which the unit empties in the next
cycle, so a decode waiting for a busy decoder never holds up an encode or a
load behind it.

The register banks that keep a value for many cycles and are written once
per job, descriptor or register write sit on clocks gated by
``kl_clock_gate``. Each gate's enable is the write enable it replaces, so
these flops have no hold multiplexer and no clock while they keep their
value. Address bits that are always zero are counted in the table, although
synthesis removes them. The gates of the ring set-up registers are also open in reset, since
those registers have a reset value. Control state, indices, counters and
registers that load every cycle stay on the plain clock. ``test_en`` opens
every gate for scan.

.. list-table:: Gated register banks of ``kl_regs_jobq``
   :header-rows: 1

   * - bank
     - bits as written
     - gate enable
   * - entry descriptor fields (unit, ring, slot, opcode, cookie, HARQ
       flags, MAX_ITER, E, K0, S, P, addresses, index, store slot), per entry
     - 232
     - allocation of the entry
   * - entry status, per entry
     - 8
     - allocation, check done, unit done
   * - entry T, per entry
     - 16
     - allocation, check done
   * - entry decode results (iterations, weight, CRC and its flags), per
       entry
     - 48
     - allocation, decode done
   * - descriptor fields of the first beat
     - 114
     - first descriptor beat
   * - descriptor addresses of the second beat
     - 96
     - second descriptor beat
   * - descriptor request (ring, address, index)
     - 50
     - start of a fetch
   * - dispatch fields
     - 190
     - launch of a job
   * - record store (cookie, opcode, index, status, iterations, weight, CRC
       and its flags), per ring and store slot (16 records)
     - 112
     - move of a job's record into the slot
   * - completion record and its address
     - 160
     - record build
   * - ring set-up registers (descriptor and completion base and size), per
       ring
     - 88
     - register write while the ring is idle, or reset
   * - first dropped cookie, per ring
     - 32
     - first dropped record, enable of the ring, or reset

``kl_dma``
~~~~~~~~~~

Each read client queues up to four requests. ``kl_dma_split`` cuts a request
into bursts of at most 16 beats that stop at 4 KB boundaries, and round-robin
arbiters issue one AR and one AW at most every second cycle, with eight
bursts of each kind outstanding at most. R beats are routed by ID. A write
burst enters a FIFO when its AW is issued, before the slave takes the
address, and the FIFO streams each client's W beats in AW order. A slave
that waits for WVALID before it raises AWREADY therefore gets its data.
Per-client counters turn B responses into one ``wdone`` per request.

R beats wait in a buffer, and RREADY is a flop set one cycle ahead from the
buffer fill, so it never waits on a client. The rule counts the beat taken at
the edge but not the one leaving. With a client taking a beat every cycle the
buffer holds one beat and takes a second at each edge, so the rule sees two,
and a third place keeps RREADY high.
The FIFO depth is a power of two, so the buffer has four places.

``kl_profile_tbl``
~~~~~~~~~~~~~~~~~~

The header rules are checked as the header beats arrive. The list rules run
in three passes of one entry a cycle (``kl_profile_tbl_check``) while the
table words stream into the stores, and the lists with their precomputed
flags sit in flops (``kl_profile_tbl_lists``). The phase table store is
``kl_ram_1p`` and maps to eight 256 x 256 SRAM macros at the default build,
and the frontend store to twenty 128 x 64 macros. A broadcast
(``kl_profile_tbl_bcast``) has priority on a store, and load words wait
behind it in a 64-word read-ahead buffer (``kl_dma_read_buffer`` without
its pass-through). The loader reads the header
first and then requests of at most 32 beats, and it issues a request only
when the buffer has a free place for each of its words, so every image beat
is taken in the cycle it arrives and a broadcast never holds the shared read
channel. Four requests fill the buffer, which keeps as many beats in flight
as the DMA's eight bursts. After a read error, an abort or a refusal no new
request is issued, and the beats already requested are taken and dropped
before the completion. A header rule is decided before the first table beat
arrives, so no credit has come back by then, and a load refused on its
header has asked for the header and at most the four requests that fill the
buffer. This gives the bound on the beats that such a load reads in the
interface specification (Profile image). A broadcast word leaves two cycles
after its read.

The column links of the layered schedule come from the column pass. Its
entries pass through a window of five, and an entry is linked when it sits in
the middle, so the window holds every other circulant of its column. The
entry's place in its column (from the column's first flag) and the column
degree (from the row pass's counts) choose a and b among its neighbours, two
comparators give the availability bits, and one write a cycle stores the
fields behind a clock gate per entry. The last links are written early in the
degree pass, so a load takes as many cycles as before.

``kl_frontend``
~~~~~~~~~~~~~~~

A fill first copies the frontend image into the working tables when the
slot or generation changed (150 cycles), then initialises the half 16
symbols a cycle with the erasure index or the HARQ bytes, then reads the
samples. ``kl_frontend_chan`` unpacks four symbols a cycle and runs T1, T2
and T3 in three stages of one lookup each. ``kl_frontend_rmatch`` finds the
start symbol by walking the base columns and then generates four codeword
positions a cycle. Its cursor, the end of the current run and the count of
symbols left are kept from the first slot of the group being filled, so a
group that fills moves each of them by a constant. A flag, decided a cycle
ahead, tells whether the current run ends within the group, and only then is
the length of the next run added to the run end. A cycle fills from the
current run and the next one, so a group takes a cycle more for each run
end inside it beyond the first, up to four cycles when runs of one symbol
follow each other (a circular buffer of T = 1, for example).
``kl_frontend_combine`` splits a group
over as many cycles as its fullest bank needs, reads, combines and writes
each symbol, and forwards a symbol that recurs within three cycles from the
pipeline. The channel memory (``kl_frontend_chmem``) has ``LANES``
one-read-one-write banks per half.

The HARQ bytes and the samples come through two ``kl_dma_fetch`` units (see
Read fetch units). A unit asks for at most 32 beats at a time, and only when
its window of 128 beats has room for all of them, so the frontend takes every
beat in the cycle it arrives and never holds the shared read channel. Four
requests of two bursts each fill a window, so a unit alone can keep the DMA's
eight bursts outstanding. A beat passes straight through while the buffer is
empty, so the buffer adds no cycle to a fill.
After an abort or a read error no request is issued, and the beats already
asked for are taken and dropped before the half is handed over.

The working tables (``kl_frontend_table``) sit in flops. T1, T2 and T3 are
held once, with one read port per symbol. The 64 x 64 combine table is held
in two copies of two read ports each: symbol slots 0 and 1 read the first
copy (``u_comb_low``) and slots 2 and 3 the second (``u_comb_high``). The
fill writes both copies from the same words in the same cycles, and each copy
has its own table and word gates. The blocks that write the word registers
carry the ``keep`` attribute so that synthesis, which joins equal registers,
leaves both copies in place. The attribute stands on the block and not on
the register, because on a register it also keeps the output net, and
synthesis then puts an inverter behind every flop of the inverting flop cell.

A job with HARQ_OUT is handed to the decoder only after its HARQ write has
been acknowledged, which also keeps the HARQ read-after-write order. A fill
of 2,048 symbols at m = 2 takes 522 cycles of sample processing and 680
cycles in all.

``kl_encoder``
~~~~~~~~~~~~~~

``kl_encoder_unpack`` writes the information symbols into banked buffers.
``kl_encoder_synd`` accumulates the partial syndromes one circulant and
``LANES`` checks a cycle through the wrap-and-rotate access, and
``kl_encoder_solve`` solves the cyclic staircase ``LANES`` lifts at a time.
``kl_encoder_walk`` walks the rate-matched positions and
``kl_encoder_pack`` packs the transmission into beats.

The information beats come through a ``kl_dma_fetch`` unit like the
frontend's, whose buffer holds the longest information read, so the encoder
takes each beat as it arrives although it uses one only as its groups leave
(every 8 cycles at 8 lanes and GF(4)). An abort or a
read error stops further requests, and the job completes once the beats
already asked for have arrived.

The walk starts at the end of setup and runs beside the information read,
so a job that ends early may leave it offering a segment. Every job leaves
through the done state, and there the walk returns to idle and the solve is
cleared, so the next job finds both idle when it loads its Z.
``kl_encoder_chk`` asserts that in idle and setup the walk is idle and no
unit still runs or holds a result.

Both writers of the buffer go through one more register stage (enable,
address and data) in front of the banks. Every data bit fans out to all the
words of its bank (128 at the default build), and without that stage the
parity write went from the solve's row address through the multiply and
that net in one cycle. The syndrome and transmission reads start at least
three cycles after the last write they need, so the stage adds no cycle to
a job. ``kl_encoder_chk`` asserts that no buffer read comes in a cycle in
which a registered write is pending.

Decoder core
~~~~~~~~~~~~

``kl_iter_ctl_steps`` copies the row and column lists of a profile from list
port A into local tables once per profile change, then issues one step a
cycle with the degree-drop bubbles. The copies keep, per row, the last
row-order index and the degree, and per column the first column-order index
and the degree (208 bits), each entry behind its own clock gate.
``kl_iter_ctl`` sequences the passes, counts the syndrome weight and runs the
table-bank policy.
``kl_msgmem_perm`` is a four-stage pipeline from step to lane bus: address,
RAM read, rotate, lane register. Its write-back records sit in a ring of
eight nodes of sixteen edges, addressed by node and edge number, and each
lane bus has its own group parity. A layered step takes the same four
stages to the variable-node bus and then two delay registers to the
check-node bus, which hold the rotated channel index, the decision and the
node fields. Its records also keep the two symbol addresses of the step, in
a store of their own that only layered steps write, so that the decision
goes back through the inverse rotation to a bank address per bank. The ring
is not deepened for the longer layered latency, because at degree 4 a node
stays about 18 cycles from its first step to its last write and a new node
comes every 4 cycles, so about five nodes are in the ring.

``kl_lane_tbl`` runs the load sequence and keeps the bank tags and the bank
selects once, a tag per bank and a select per table set. The tables
themselves are held in one copy of the banks per lane pair
(``kl_lane_tbl_pair``, 8 copies at the default build, 4 at 8 lanes and 16 at
32). A copy holds seven ``kl_flop_table`` instances, each with the two banks
of its set, with two read ports each (six on CN_CONV), serving only its own
two lanes, so a stored bit feeds 2 or 6 read trees instead of 16 or 48 and
the layout can place each copy beside its lanes. A table takes a broadcast
word only while its own set loads. Each copy stores 59,392 bits at the
default build, 475,136 in all.

A broadcast word is taken into the shared word register of ``kl_lane_tbl``
and, one cycle later, into a word register in every copy, behind a clock gate
of its own. All copies then write the same word into the idle bank of the
loading set in the same cycle, through their own bank and word gates. A load finishes once the
shared word register is empty, so the copies write the last word on the edge
that raises ``s_load_done`` and the tag. The profile store sends ``m_tl_done`` a
cycle after the last word, so ``s_load_done`` still comes three cycles after
that word, as it did with one copy. A cancel also drops the word on its way
from the shared register to the copies, so no copy writes a bank after its
load has ended. The copies are identical, and synthesis would merge them, so
each instance carries the ``keep_hierarchy`` attribute and stays a module of
its own in the netlist. ``kl_cnp`` has one
shared control and ``LANES`` datapaths (``kl_cnp_lane``). A row group starts
to leave in the cycle its edge 0 is in ``CN_MUL``. The first step takes t_0,
t_1 and b_1 from the arrival stages, and every later step reads the stores
for the step after it, so the first check-node output leaves four cycles
after the row's last arriving edge. The lanes stay enabled d + 2 cycles
after the last edge of a pass, because ``CN_INV`` takes one edge a cycle. A
group never waits to leave: the bubbles that ``kl_iter_ctl`` inserts at a
degree drop put the group before it in its last step by then. The syndrome
flag comes two cycles after the row's last arriving edge. ``kl_vnp`` has the same structure
(``kl_vnp_lane``), with the first output two cycles after a node's last edge
and the decision one cycle later.

A layered edge passes ``kl_vnp`` without a node. Its ``VN_A`` address comes
straight from the lane bus, a cycle earlier than that of a flooding edge, and
the result goes with y_b into the ``VN_B`` address register, so v2c is in the
output register two cycles after the edge arrived, when ``kl_msgmem_perm``
presents the step to ``kl_cnp``. The check-node lane registers v2c in place of
the message. As the edge leaves the input stage, the message used and the
decision read go into a store of 24 entries (both slots) per lane, each entry
behind a clock gate shared by the lanes, and the departure reads the entry
at the edge's combine stage. The group two behind, which shares the slot, can
write the same entry in that same cycle at the earliest, so the plain
degree-drop bubbles are enough and no extra bubble is needed. After
``CN_INV`` the lane looks up ``VN_DEC`` with v2c and c2v through the ports
of ``kl_vnp`` and holds c2v one more cycle, so a layered output leaves five
cycles after the row's last arriving edge and the lanes stay enabled d + 3
cycles. The store and its gates add 25 clock gates to every build.

``kl_output``
~~~~~~~~~~~~~

The output stage reads one aligned decision word a cycle, packs the symbols
m bits each into a 256-bit accumulator and pushes 128-bit beats into a FIFO
toward the DMA. Each pushed beat is also registered, and a cycle later it
steps the CRC by 128 bits at once. Every CRC bit is an XOR of a constant
subset of the beat and the register, one matrix for each polynomial, which
makes trees of seven levels. We run the CRC over whole beats, the received
field and the zeros after the end of the stream included. A message
followed by its own CRC and any number of zeros leaves an init-0 CRC with a
zero remainder, so the field matches exactly when the register ends at zero.
The received field for the completion record is cut from the last beat and
the top 24 bits of the beat before it. Reads stop only while the DMA FIFO
lacks room for two beats, so a CRC job takes the same cycles as one without.

Clock gating and power
----------------------

Every register bank that holds its contents over many cycles is clocked
through ``kl_clock_gate``, which synthesis maps to the ASAP7 integrated clock
gate (ICG). The gate's enable is exactly the write enable it replaces, so
the stored flops take their data input straight from the write data, with no
hold mux. This removes the short flop-to-mux-to-flop loops that needed most
of the hold buffers of the first layout, and a bank that is not written sees
no clock at all.

The gates sit one per loaded word. Tables are loaded a word at a time and
memories are written a word at a time, so a word is the natural unit, and
one ICG (0.26 um2) replaces a hold mux on every bit of the word (an AO22
cell is 0.13 um2). That pays from two bits up, and the narrowest gated word
has four. Word gates hang under a gate on the write enable of the whole
bank, so the clock pins of an idle table or memory stay still. The flop RAMs
add a row gate per 16 words between the two, because the edge memory is
written almost every cycle and a write should only toggle the gates of its
own row. An example is one bank of the edge memory at the default build: a
write gate, 24 row gates and 384 word gates, of which one write toggles
1 + 24 + 16.

.. list-table:: Gated banks at the default build
   :header-rows: 1

   * - bank
     - storage
     - gates
     - structure
   * - lane tables (``kl_lane_tbl_pair``, ``kl_flop_table``)
     - 8 copies of 7 tables, 2 banks of 118 words of 256 bits in each copy
     - 2,008
     - word register gate per copy, then bank gate, word gate
   * - frontend working tables (``kl_frontend_table``)
     - 5 tables (the combine table twice), 246 words of 256 bits
     - 251
     - table gate, word gate
   * - channel memory (``kl_frontend_chmem``)
     - 32 banks of 128 x 6
     - 4,384
     - write, row and word gates (``kl_ram_flops``)
   * - edge memory (``kl_msgmem_perm``)
     - 16 banks of 384 x 5
     - 6,544
     - write, row and word gates
   * - decision memory (``kl_msgmem_perm``)
     - 16 banks of 128 x 4
     - 2,192
     - write, row and word gates
   * - encoder information buffer (``kl_encoder``)
     - 16 banks of 128 x 4
     - 2,192
     - write, row and word gates
   * - encoder partial syndromes (``kl_encoder_synd``)
     - 64 x 64
     - 69
     - write, row and word gates
   * - circulant lists (``kl_profile_tbl_lists``)
     - 4 slots of 48 entries
     - 580
     - slot gate, then row fields, column fields and degrees per entry
   * - check-node edge stores (``kl_cnp``, ``kl_cnp_lane``)
     - label rows of edges 1 to 11, t of edges 2 to 10 and b_2 to b_11, two
       slots, shared by all lanes
     - 43
     - store gate, entry gate
   * - edge records of the message memory (``kl_msgmem_perm``)
     - 128 x 22
     - 137
     - write, row and word gates
   * - staircase rows a_r (``kl_encoder_solve``)
     - 8 x 64
     - 8
     - row gate
   * - slot records (``kl_profile_tbl``)
     - 4 slots of 88 bits
     - 4
     - slot gate
   * - list copies (``kl_iter_ctl_steps``)
     - 8 row entries of 10 bits, 16 column entries of 8 bits
     - 26
     - table gate, entry gate

That is 18,438 gates in all (12,462 at the 8-lane build, which has 2,048
edges and 4 lane table copies of 89 gates, both counted by elaborating the
build with ``make elab`` and ``tools/elab --build l8``). ``kl_regs_jobq``
gates its ring registers, descriptor beats, job entries and record stores
itself, with 57 more gates at the default build. The macro RAMs (the phase
and frontend table stores, the buffers of the read fetch units, and
the macros of any larger build) are not gated further, because their chip
selects are already low whenever they are not accessed.

These stay on plain enables, because they hold a value for a few cycles or
are small, or for the reason given:

* pipeline and stage registers, which hold a value for a few cycles
* FIFOs (``kl_fifo``, at most 16 entries)
* the two-group stores of ``kl_vnp_lane``, and the node degrees and decision records of ``kl_msgmem_perm`` (8 entries
  each)
* the label and scalar registers of the encoder (at most 8 labels each) and
  the count registers of the profile checks
* the one- and two-bit flags of the circulant lists
* the read data registers of the flop RAMs, one word each

No gated bank of the datapath units is reset. Whether a table or memory
holds valid data is kept in reset control state (bank tags, slot valid
flags, job state), so none of their gates has to open in reset. The ring
set-up and dropped-cookie registers of ``kl_regs_jobq`` do have reset values,
and their gates open in reset.

The enables must meet the ICG's setup time to the rising edge at its own
clock pin, which comes earlier than at the flops. Every enable comes from
registers through a few levels of logic: a table's word index from the
broadcast register compared with the word number, or a RAM's write address
after its caller's bank select (the frontend's crossbar, the edge memory's
wrap select) compared with the row and word numbers. The check-node store
decodes its entry one stage early, so its entry gates take their enables
straight from flops.

``test_en`` opens every gate for scan test and is held low in functional
operation. The simulation model of the gate is a latch that is
transparent while the clock is low, so it starts correctly from any initial
state once the clock has been low.

Quiescing
~~~~~~~~~

``STATUS.QUIET`` is ``kl_regs_jobq``'s no-job flag ANDed with the idle
flags of every unit. The bound checker ``kl_top_chk`` counts the cycles
since the queue emptied (``STATUS.IDLE`` set and ``STATUS.BUSY`` clear).
After 16 such cycles, and in every cycle in which ``STATUS.QUIET`` reads 1,
the checkers that it binds into every clock gate, RAM wrapper and lane
require each gate enable, RAM enable and lane enable to be low. The gates
under ``u_regs_jobq`` are exempt, since register writes and descriptor
fetches open them while the block is quiet. The checkers read the flag of
``kl_top_chk`` by an upward name, so the binds only apply to the top-level
build.

Wide fields and table sets
--------------------------

The wide-field build decodes and encodes GF(32) and GF(64) codes with 6-bit
messages. The method, the passes, the lane array and the job flow are those
of the other builds. What changes is the width of a symbol and a label, the
size of the tables, the depth of the channel table chain and when the lane
tables are loaded.

Field limit
~~~~~~~~~~~

``GF_M_MAX`` is a build parameter of ``kl_top`` and of every unit that
carries a symbol or a label. It is 4 in the default, 8-lane, 32-lane and
4-bit builds, whose symbol and label logic is then what it was, and 6 in the 6-bit build,
which is the wide-field build (16 lanes, 6,144 edges, ``MSG_W`` = 6).
``kl_top`` stops elaboration for any other pair than ``GF_M_MAX`` = 4, or
``GF_M_MAX`` = 6 with ``MSG_W`` = 6, because the arithmetic has the five
polynomials up to GF(64) and the store layout is set for these two. Every width that carries a symbol or a label is ``GF_M_MAX`` bits:
the decision memory, the syndrome accumulators, the encoder buffers, the
output packer, the ``VN_DEC`` entries, the label field of the list entries
and the label row index of ``CN_MUL`` and ``CN_INV``. The field degree of a
profile stays a 3-bit field.

The GF arithmetic is one header, ``kl_gf.vh``. ``kl_gf_mul`` is a
carry-less product of two ``GF_M_MAX``-bit operands followed by the
reduction of the profile's m, chosen by a mux after five fixed reductions
(x^2 + x + 1, x^3 + x + 1, x^4 + x + 1, x^5 + x^2 + 1, x^6 + x + 1), and
``kl_gf_inv`` is a constant table per field. The encoder's partial
syndromes and staircase solve and the loader's label ratio check use them,
and each call site instantiates them at ``GF_M_MAX`` bits so that a build
with ``GF_M_MAX`` = 4 keeps its 4-bit logic.

The check-node syndrome multiplies every lane's decision by the same row
label, so the field is not decoded in the lanes. The check-node input stage
builds the label's multiplication matrix once (``kl_gf_mul_matrix``, whose
column j is the label times x^j, already reduced by the profile's m) and
registers it, and each lane forms its product as an AND-XOR of that matrix
with its decision (``kl_gf_matrix_product``). A field decode shared by all
sixteen lanes had missed the clock in the wide-field build.

Tables index a label's row as label - 1 (2^``GF_M_MAX`` - 1 rows), which
gives the 576-word GF(64) image of 288 check-node and 288 variable-node
words. The lane tables store only the rows that exist, and the check-node
lane forms label - 1 from the step's label before the message arrives, so
the decrement is not on a lookup path.

Profile store
~~~~~~~~~~~~~

The profile header grows to 288 bytes with the message width and field limit
of its tables at bytes 256 and 257, and the loader refuses an image whose m is
above ``GF_M_MAX`` or whose two layout bytes differ from the build's, like any
other failed header rule. At ``GF_M_MAX`` = 6 the phase slots are packed at
their own size, 576 words (16 x 576 words, 288 KB in one-port macros), and
the slot base is phase slot number times 576, a shift and an add. The other
builds keep the power-of-two slot.

Table sets
~~~~~~~~~~

A whole GF(64) image takes 576 cycles to broadcast, longer than a pass at
most code sizes, and a load started a pass earlier would fill a bank with a
phase that a converging job never reaches. So the phase image is split into
a check-node set (``CN_MUL``, ``CN_CONV``, ``CN_INV``, ``CH2MSG``, the
first W_CN words) and a variable-node set (``VN_A``, ``VN_B``, ``VN_DEC``),
in every build. Each lane pair copy holds two banks of each set, and
``kl_lane_tbl`` keeps a tag (slot, generation, phase) per bank of each set.
``kl_iter_ctl`` keeps the bank select of each set and hands both selects to
the lane tables. One broadcast serves both sets, one set load at a
time, and a load request names the set. The profile store broadcasts only
that set's words, with their word indices in the phase image.

``kl_iter_ctl`` decides the loads. The current job is the one whose passes
run, and the next job is the one that the frontend has handed over and that
waits for the decoder. A set is wanted when it is named by one of the rules
below, and it is loaded only when no bank of its kind holds it with a valid
tag or is loading it. Let the current job be in iteration k of phase p, and
let p' be the phase of iteration k + 1.

* A check-node pass of phase p needs the check-node set of p in a bank, and
  a variable-node pass needs the variable-node set of p. A pass whose set is
  not in a bank waits before its first step and wants that set, so a pass
  can always get its set loaded, also after a cancel.
* When p' differs from p and k + 1 is within the job's iteration limit, the
  check-node set of p' is wanted during the variable-node pass of iteration
  k. That pass runs only after the check-node pass of iteration k has found
  a nonzero syndrome, so the job will enter p'.
* The variable-node set of p is wanted during the first check-node pass of
  p, including the job's first pass.
* Once the current job needs no other set of a kind for the rest of its
  iteration limit, that kind's set of the next job's first phase is wanted,
  and the two kinds are handled apart. A next job that already carries an
  error status, or whose ring is being aborted, wants nothing.

A load goes into the idle bank of its kind, which is the bank that the
current job does not need for the rest of its iteration limit. A bank
holding a set that the current job still needs is never a load target. The
select of a kind moves to the other bank at the first step of the pass that
needs the set in it. When several sets are wanted at once, the one for the
current job's next pass goes first, then the next job's check-node set, and
then its variable-node set. A request that cannot start because its slot is
invalid or being rewritten (``prof_busy``) holds nothing, so the broadcast
stays free for the others. The jobs queue's load-pending flag does not stop
a set load, because the jobs that the pending load must wait for are the
jobs that need these sets.

A set load that no job in the decoder needs any longer is cancelled within
four cycles, and its bank's tag is cleared. This happens when a job ends
while the variable-node set of its new phase loads (a zero syndrome in the
first check-node pass of that phase), and on an abort, unless the next job
needs the same slot, generation, phase and set. An abort ends the aborted
ring's current job at the end of its running pass, or at once while the job
waits for a set, and it drops an aborted next job in the same way. A
cancelled load does not count in ``TABLE_LOADS``, which counts loads that
complete. A cancel decided in the cycle in which the load completes comes
too late. The load then counts and its tag becomes valid, which does no harm
because the bank holds the whole set (a slot being rewritten still keeps the
tag invalid). A bank whose tag is not valid is never selected, and a lane
never reads a bank of either set while it is being loaded.

Back-to-back decodes of one profile still load nothing in steady state: at a
phase switch the banks freed still hold the first phase's sets, and the
next job selects them.

A set load takes its word count plus six cycles from the accepted request
to the valid tag, and one more from the decision in ``kl_iter_ctl``. At the
default build the sets are 42 and 76 words, so a phase's check-node set
loads within the variable-node pass before the switch as before. At GF(64)
each set is 288 words, about 295 cycles, so it fits in a pass of 295 steps
or more (4,720 edges or more on 16 lanes). A smaller code waits, and a
Z = 16 GF(64) code waits in every new phase.

Frontend, encoder and output at wide fields
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The frontend chains m - 1 channel tables, ``T1`` (sample, sample) and ``T2``
to ``T5`` (index, sample), one lookup a stage, so a build with ``GF_M_MAX``
= 6 has five table stages and the frontend image 198 words. At m = 6 four
symbols take 24 samples (96 bits), so a symbol's samples straddle two
128-bit beats, as they already do at m = 3. The unpacker keeps the unused
part of a beat and takes four symbols a cycle while the read channel
delivers enough bits, and fewer when it does not. The HARQ bytes are read
before the samples of a job, so a job's own HARQ read does not compete with
its samples. The read channel is shared with descriptor, encoder and profile
reads and with the next job's HARQ read, and at m = 5 and 6 the fill then
runs at the rate the read channel leaves. It still overlaps the previous
decode.

The encoder reads m-bit information symbols and writes m-bit codeword
symbols as contiguous bit fields, least significant first, so 5-bit and
6-bit symbols straddle bytes, as 3-bit ones do. Its buffers, the output
packer and the CRC input follow ``SYM_W``. The packer's accumulator takes
``LANES`` symbols of up to 6 bits a cycle (96 bits at 16 lanes), so it
stays within its 256 bits.

Sizes at the wide-field build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - item
     - ``GF_M_MAX`` = 4, ``MSG_W`` = 5
     - ``GF_M_MAX`` = 6, ``MSG_W`` = 6
   * - phase image, check-node and variable-node set
     - 118 words, 42 and 76
     - 576 words, 288 and 288
   * - phase table store
     - 16 x 128 words, 64 KB
     - 16 x 576 words, 288 KB
   * - frontend image and store
     - 150 words, 4 x 150 words
     - 198 words, 4 x 198 words, slot base slot x 198
   * - lane table bits per pair copy, both banks of both sets
     - about 60,000
     - about 294,000
   * - decision memory
     - 2,048 x 4 bits
     - 2,048 x 6 bits

The lane tables of the wide-field build come to about 2.35 Mb of flops, more
than any reduced layout of that build can take, so it is not laid out. One
lane table copy synthesizes to about 720,000 cells, so the whole build comes
to about 6.3 million, and its synthesis would need about 28 GB of memory.
The wide-field build is therefore synthesized and timed unit by unit, with
one lane table copy standing for the eight.

Layered schedule
----------------

A profile can ask for a layered schedule instead of flooding. A layer is one
base row with all Z of its checks, and an iteration runs the layers once each
in the order in which the rows appear in the row-order list. Each layer reads
the newest check-to-variable messages of every column it touches, so a frame
needs about half the iterations of flooding. Layered and flooding jobs use the
same image layout, table sets, lane table ports and job flow, and they mix
freely in the rings and in the decoder. The schedule is a byte of the profile
header, and ``kl_iter_ctl`` reads it per job from the slot's record.

Datapath
~~~~~~~~

Only check-to-variable messages are kept in the edge memory. For an edge of
layer r on symbol v in column j, the variable-to-check message (v2c) is formed
in the step from the channel index of v and the stored messages on the
column's other edges, and the check node then runs as in a check-node pass.
At departure the new message c2v overwrites the edge, and the new decision of
v is ``VN_DEC`` [v2c × 2^W + c2v], written to the decision memory.

A column has one or two other circulants besides the step's own. We call
them a and b, a being the one earlier in the column-order list. The v2c
message of a step is:

.. list-table::
   :header-rows: 1

   * - other edges read
     - v2c
   * - none
     - ``CH2MSG`` [ch], taken by the check-node lane as in a first pass
   * - a only
     - ``VN_A`` [ch, y_a]
   * - b only
     - ``VN_A`` [ch, y_b]
   * - a and b
     - ``VN_B`` [``VN_A`` [ch, y_a], y_b]

In iteration 2 and later every other edge is read. In iteration 1 an other
edge is read only if its row comes earlier in the layer order, because only
then has this job written it. With rows contiguous in the row-order list,
that is exactly when the other circulant's row-order index is below the
step's own. The loader works out a, b and these two availability bits for
every circulant while it checks the lists, so the decoder never searches.
An edge memory word is therefore never read before the job has written it,
and the edge memory needs no clearing between jobs.

A degree-3 step reads two edge words of the same symbols, and a bank of the
edge memory has one read port. So the edge memory has a second copy of the
same shape. In a layered job both copies are written with every c2v, copy A
is read for edge a and copy B for edge b. A flooding job neither reads nor
writes copy B, and its chip selects stay low.

The step reads the channel index, edge a from copy A, edge b from copy B and
the decision, all of the symbols of one check-node group, so every read goes
through the check-node permutation at the step's shift (the block word or the
next one, then the rotation by s mod ``LANES``). The c2v and the decision are
written back through the reverse rotation, to the edge address of the step's
own circulant in both copies and to the symbol address in the decision
memory. The decision memory write therefore takes a bank address per bank,
as the edge memory write does.

The edge memory holds a circulant's Z messages in symbol order (word w of
the circulant's block, bank b, holds the edge of symbol offset w ``LANES`` +
b), as in flooding, so the words of the column's other circulants for the
same symbols sit at the same word offsets and rotation as the step's own,
and only the block base differs. Within a layer no two steps touch the same
symbol, because a base row holds a column at most once. Between layers the plain rule holds: layer r + 1 takes
its first step only after the last write of layer r is done
(``mm_idle``). It costs the lane tail, about d + 14 cycles a layer at the
default build. An earlier start would be allowed where it gives the same
result, and it is not built.

Lane buses in a layered step
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``kl_iter_ctl`` marks a layered step with step kind ``STEP_LAYER`` (3) and
adds the fields below to the step stream. The other fields are those of a
check-node step of the same circulant and row group.

.. list-table:: Step fields of a layered step
   :header-rows: 1

   * - signal
     - meaning
   * - ``m_step_read_a``, ``m_step_read_b``
     - read edge a from copy A, edge b from copy B
   * - ``m_step_base_a``, ``m_step_base_b``
     - edge memory block of circulants a and b (index × Z / ``LANES``)
   * - ``m_step_first_pass``
     - neither edge is read, so the check node takes ``CH2MSG`` [ch]
   * - ``m_step_syn``
     - high, every layer computes its syndrome

On every other step the four new fields are zero, so the base multipliers
stay still in flooding jobs.

``kl_msgmem_perm`` presents the step on the variable-node bus with
``vn_in_layered`` high, ``vn_in_read_a`` and ``vn_in_read_b``, the channel
index on ``vn_in_ch``, copy A's word on ``vn_in_msg`` and copy B's on
``vn_in_msg_b``, all in lane order. Node start, end, edge and degree are not
used by a layered edge. ``kl_vnp`` returns v2c on ``vn_v2c`` exactly two
cycles later (``VN_A`` in the first cycle, ``VN_B`` or a register in the
second). In that same cycle ``kl_msgmem_perm``
presents the step on the check-node bus with ``cn_in_layered`` high,
``cn_in_msg`` holding the channel index and ``cn_in_dec`` the decision read,
and ``kl_cnp`` takes ``vn_v2c`` as the lane's message unless
``cn_in_first_pass`` is high. In a layered step ``cn_in_table_en`` and
``cn_in_syn_en`` are high.

The check-node lane keeps the message it used (v2c, after ``CH2MSG`` where
that applies) and the decision with each edge in its row-group store. At
departure it looks up ``CN_INV``, registers c2v, and looks up ``VN_DEC`` with
v2c and c2v through the ``VN_DEC`` port of its own lane. ``kl_cnp`` drives
that port through ``kl_vnp`` (``cn_vdec_en``, ``cn_vdec_addr``), which
forwards the address when the enable is high and its own otherwise, and both
units see ``vn_dec_data``. ``kl_vnp`` never looks up ``VN_DEC`` in a layered
job. Each variable-node lane keeps its own ``VN_DEC`` address in a register
that loads only at a node's first step, because the output register that
used to give the address also carries a layered edge's v2c. So the lane's
own address holds while layered edges pass, and ``kl_vnp_chk`` asserts it. The output then carries c2v on ``cn_out_msg`` and the new decision on
``cn_out_dec`` in the same cycle, one cycle later than a check-node pass's
output, with ``cn_out_layered`` high. ``cn_out_changed`` is high when any
lane's new decision differs from the one it read. Only the low m bits of a
decision take part in that comparison and in the syndrome.

Stopping
~~~~~~~~

Each layer computes the syndrome of the decisions it reads, as a check-node
pass does (``cn_syn_valid`` per row group). A layer is clean when every row
group's syndrome is zero and no write-back of the layer changed a decision.
``kl_iter_ctl`` counts consecutive clean layers. The count is held at zero
through iteration 1, because some decisions read there may still be the
previous job's, and it counts from layer 0 of iteration 2. A layer that is
not clean sets it back to zero. When it reaches Mb the job ends with
success, ``ITERATIONS`` is the number of the iteration that the last layer
belongs to, and ``SYNDROME_WEIGHT`` is 0. Those Mb layers read one decision
vector that none of them changed, and every row's syndrome on it is zero, so
success never comes with a nonzero syndrome.

A window can close across an iteration boundary. For example with Mb = 8,
layers 5 to 7 of iteration 3 and layers 0 to 4 of iteration 4 clean give
success after layer 4 with ``ITERATIONS`` = 4.

When the last layer of iteration ``MAX_ITER`` ends without success, the
final syndrome-only check runs over every row as in flooding, and the job
ends with ``ITERATIONS`` = ``MAX_ITER``, converged when the syndrome is zero.
At an iteration limit of 1 the job runs iteration 1 and the final check.

The decision memory is read and written from layer 0 on. ``kl_iter_ctl``
keeps one ownership flag on it: the flag is dropped when a job whose result
``kl_output`` will read (status OK or NOT_CONVERGED) is handed over, and
raised again by ``dec_release`` once ``kl_output`` has read the decisions. A
job that ends with an error or an abort never touches the flag. The first
layer of a layered job, like the first variable-node pass of a flooding job,
waits while the flag is down. So a job ended between two decodes can neither
let the next one overwrite decisions still being read nor make it wait for a
release that never comes. A layered job's first layer also waits for
``mm_idle``, so no step of the job before it is still in flight.

Table sets in a layered job
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every layered step uses both sets of its iteration's phase, the check-node
set in ``kl_cnp`` and ``VN_DEC``, and the variable-node set in ``kl_vnp``. A
layer waits before its first step until both sets of its phase are in
banks. ``kl_iter_ctl`` pulses ``table_wait``, registered and so one cycle
late, for every cycle in which the first step of a pass or layer is held only
because a set of its phase is not yet selectable, and ``TABLE_WAIT`` counts
these pulses. A cycle in which the step also waits for the decision release
does not count. The tag of a finished load reaches ``kl_iter_ctl`` a cycle
after it turns valid, so that cycle counts too. The bank selects
of both sets move at layer 0 of the iteration that starts the phase.

Let iteration k run phase p = p(k), and let p' = p(k + 1) be the phase that
iteration k + 1 runs, with p' different from p and k + 1 within the job's
iteration limit. Two phases with the same start are never both loaded, since
only the later of them runs. Both sets of p' are wanted, the check-node set
first, once the job is sure to enter iteration k + 1:

* in iteration 1, from layer 0, because a job never ends in iteration 1
  before its limit;
* in a later iteration, once its first layer that is not clean has drained,
  because the window of Mb clean layers cannot then close within iteration
  k. A layer's clean flag is known only after its last write-back, so the
  request is made in the cycle in which the layer is seen drained. An
  iteration whose layers are all clean ends the job.

So every layer that waits for a set has that set's load started or queued.
The first-phase sets of the next job, the load order among requests, the
idle bank of each set, cancels and aborts follow the flooding rules per set
(see Table sets). A pending LOAD_PROFILE never stops a set load, because it
waits for exactly the jobs that need these sets. A load stops only while its
slot is invalid or being rewritten.

An abort of the ring of a running layered job stops its layer at the next
row-group boundary, as it stops a flooding pass, and ends the job once the
issued steps have drained. A job that waits for a set or for the decision
release is ended at once. A set load for the aborted job is cancelled once
the job has ended, so a load that completes while the stopped layer drains
still counts in ``TABLE_LOADS``.

Loader
~~~~~~

The loader refuses a schedule byte other than 0 (flooding) or 1 (layered).
In its list passes it writes, for every row-order entry, the row-order index
of circulants a and b of the entry's column, the column degree, and the two
availability bits (a or b has a lower row-order index than the entry). These
fields sit in the row-order entry of list port A beside the existing ones
(field positions in ``kl_defs.vh``). For a degree-2 column b is unused and
reads as zero with its availability bit clear.

Budgets
~~~~~~~

.. list-table::
   :header-rows: 1

   * - item
     - default code (8 x 16, Z = 128)
     - GF(64) code (4 x 8, Z = 128)
   * - steps per iteration
     - 320
     - 160
   * - layer drains under the plain rule
     - about 8 x 19 = 152 cycles
     - about 4 x 19 = 76 cycles
   * - one iteration
     - about 480 cycles (flooding about 680)
     - about 236 cycles
   * - both sets of a phase
     - 118 words, hidden when the load starts at layer 0 of the iteration,
       up to about 132 cycles of wait (42 + 7 and then 76 + 7, one set load
       at a time) when only the last layer starts it
     - 576 words, more than two iterations, so the phase switch waits
   * - second edge copy
     - 6,144 x 5 bits in 16 banks
     - 6,144 x 6 bits

The activity, throughput and latency targets stay checked on the default
flooding profile. Under the plain rule each layer ends with its last row
group leaving alone, so the check-node lanes of a layered job run about 20%
over edges / lanes a layer, and the figures are reported as measured.

Two short codewords in the lane array
-------------------------------------

A short code leaves most of the decoder idle. In a flooding job only one
lane array works at a time, and every pass ends with a drain of about 20
cycles, a large share of a 160-cycle pass. A layered job uses both arrays
but waits out the drain of every layer. So the decoder holds two short decodes
of one profile at once, a pair, and interleaves them: in flooding one runs a
check-node pass while the other runs a variable-node pass, and in a layered
pair the two take layers in turn, each covering the other's drain. Each
decode runs exactly the passes and layers it would run alone, on its own
messages, decisions and channel indices, so only the timing changes.

Contexts and regions
~~~~~~~~~~~~~~~~~~~~

A decode in the decoder has a region, 0 or 1, which is also the number of its
context in ``kl_iter_ctl``. A pair's first decode has region 0 and its second
region 1. A decode filled alone has region 0 and uses both regions as one
memory, as before.

Every bank of the edge memory (both copies), of the decision memory and of
each channel-memory half is built as two arrays, the lower and the upper half
of its depth, each with its own read and write port (``kl_ram_1r1w``). A unit
forms the full word address as before and adds the region's offset, half the
bank depth, for a region-1 decode. The array is then chosen by comparing the
full address with half the depth, and the word within it is the address less
that half where it is above. At the default build an edge bank has 384 words,
so its arrays have 192, and a bank of the decision memory or of a channel
half has 128 words and arrays of 64. The split is by comparison rather than
by the top address bit, because 384 is no power of two: with the top bit,
region 0 would be 256 words and a short code of 160 words a bank placed at
word 192 would share its port. A short code fits one region, because its
words a bank are at most ``EDGES`` / 2 / ``LANES`` for edges and 1,024 /
``LANES`` for symbols. A decode alone addresses across both arrays, and each
bank of a wrapped check-node read chooses its array on its own.

Bit counts, widths and banking stay as they are. Only the ports double, and
each array's enables are high only on its own accesses.

.. list-table:: Region offsets
   :header-rows: 1

   * - memory
     - words a bank at the default build
     - region-1 offset
   * - edge memory, copies A and B
     - 384
     - ``EDGES`` / ``LANES`` / 2 (192)
   * - decision memory
     - 128
     - 1,024 / ``LANES`` (64)
   * - channel-memory half
     - 128
     - 1,024 / ``LANES`` (64)

Pairing at the frontend
~~~~~~~~~~~~~~~~~~~~~~~

``kl_profile_tbl`` records a short flag per slot at load (``prof_short``). The
frontend reads ``CTRL.PAIR`` (``pair_enable`` from ``kl_regs_jobq``) when it
starts the fill of a half with a decode. If it was set, the decode's slot is
short and the fill ends, the frontend compares the next decode at its input
with the first one (same slot and generation of that slot) before taking it.
A decode that pairs is filled into symbols 1,024 to 2,047 of the same half,
HARQ bytes and erasure initialisation included. If no decode is at its
input, the frontend holds the half while ``kl_iter_ctl`` is busy with the
other half (``dec_waiting`` low), and hands it over alone once
``dec_waiting`` is high and still no decode is at its input, or as soon as a
decode arrives that does not pair. The frontend keeps at most one decode
waiting for a half, so a decode that ends the wait is filled into the other
half when that is free.

A half goes to ``kl_iter_ctl`` as one transfer on ``s_fe_job`` for a decode
alone, or two transfers back to back for a pair, region 0 first, each with
``region`` and ``pair`` set. A member whose fill failed or was aborted is
handed over in its place with its status. The first member's HARQ write is
issued from its region as soon as its fill ends, and every HARQ read, the
partner's included, waits for the write responses of all earlier HARQ
writes, as before. With HARQ output the half is handed over after the HARQ
writes of both members are acknowledged.

``kl_iter_ctl`` completes the transfers of a half only when both contexts
are free. A context is free once its decode has ended and has been handed to
``kl_output``. ``dec_waiting`` is high exactly while both contexts are free
and no half is being taken. For the table rules the decode waiting next is
the whole half at ``s_fe_job``. Both members of a pair share its slot and
generation, so a first transfer with an error status still names the phase
that its partner needs.

Two step streams
~~~~~~~~~~~~~~~~

``kl_iter_ctl`` drives two step streams into ``kl_msgmem_perm``. The
check-node stream (``m_cn_step``) carries check-node, final-check and
layered steps through the wrap-and-rotate path to the check-node lanes, and a
layered step also to the variable-node lanes, as before. The variable-node
stream (``m_vn_step``) carries variable-node steps through the aligned path
to the variable-node lanes. Each step names its region. The streams have
their own pipelines and write-back records, and each result is written back
by its own stream into its own region, so in a flooding pair the check-node
pass of one decode and the variable-node pass of the other read and write in
the same cycles on different arrays. A decode alone uses one stream at a
time, because its next pass starts only after the last write of the previous
one.

A stream issues the steps of one pass or layer at a time and takes the next
pass or layer, of either context, as soon as the last step of the previous
one has been issued. The lanes then hold the last row groups of one decode
and the first of the other, as they held two groups of one decode before, and
the degree-drop bubbles apply across the boundary. ``kl_msgmem_perm`` reports
per stream and per step region whether any step is in flight
(``mm_cn_busy``, ``mm_vn_busy``), from the step's acceptance until its last
write, and the
check-node lanes return the region of each syndrome flag and of each layered
change flag.

.. list-table:: Which stream and arrays a step uses
   :header-rows: 1

   * - step
     - stream
     - lanes
     - reads
     - writes
   * - check-node pass
     - check-node
     - check-node
     - edge copy A (or channel in iteration 1), decisions
     - edge copy A
   * - final check
     - check-node
     - check-node (syndrome only)
     - decisions
     - nothing
   * - layered
     - check-node
     - both
     - channel, both edge copies, decisions
     - both edge copies, decisions
   * - variable-node pass
     - variable-node
     - variable-node
     - edge copy A, channel
     - edge copy A, decisions

Alternation
~~~~~~~~~~~

Each context counts the passes (or layers) it has started, the final check
included. Context c may start its pass or layer n + 1 when:

* its pass or layer n has finished its last write (``mm_*_busy`` of its
  region low on both streams),
* the other context has ended, or has started its pass or layer n,
* its stream has issued every step of the pass or layer before, and, when
  the pass needs a bank select of a set to change, the lanes using that set
  are empty (both streams for a layered step, the stream's own lanes
  otherwise),
* its table sets are loaded, and for its first variable-node pass or first
  layer its decision region has been released by ``kl_output``.

When both contexts can start on one stream in the same cycle, the one with
fewer passes started goes first, and on a tie context 0. The first decode
thus leads by at most one pass. In a flooding pair with equal counts the
check-node pass of one decode runs beside the variable-node pass of the
other, and the pair takes about 2 E[max(X_A, X_B)] passes for iteration
counts X.

Each context keeps the state that one decode had: iteration, phase, pass or
layer, the syndrome weight of its pass, the stop window of clean layers, the
iteration limit, the final check, status and abort. A context's syndrome
and change flags are those tagged with its region. A decode that ends (zero
syndrome, window closed, final check or abort) leaves the alternation, and
the other runs on alone. ``kl_iter_ctl`` takes the next half only when both
contexts have ended and pulses ``ch_release`` for the half then. It pulses
``pair_start`` when it starts a half that holds two decodes that both run,
and ``kl_regs_jobq`` adds two to ``PAIRED``.

Each stream has its own step generator. List port A of ``kl_profile_tbl``
takes a row index and a column index, so the check-node stream reads a
row-order entry and the variable-node stream a column-order entry in the
same cycle.

An abort of a ring ends every context whose decode belongs to it, at the
boundary where a decode alone would stop: a flooding pass runs to its end
and a layered decode stops at the next row-group boundary, so no node is
left open in the lanes. The context ends once its issued steps have made
their last writes in its own region, which no other decode reads. A
context's first pass or layer also waits until no step of its regions is in
flight on either stream (both regions for a decode alone).

Tables of a pair
~~~~~~~~~~~~~~~~

Both decodes use one slot and generation, so the tags of the lane table
banks need no change. The two may be in different phases, one iteration
apart at most. A stream changes a set's bank select only when its lanes hold
no step, so a stream that crosses into a new phase first drains the other
decode's steps of the old one, and each set is in use in one phase at a time.
The set of a phase is needed when either context is in that phase, or will
enter it within its own iteration limit by the rules of one decode (the
variable-node pass before a flooding switch, or the layered triggers). The
idle bank of a set is loaded with a needed phase that neither bank holds. The
next half's first phase is loaded only once neither context needs another
phase of that set. A load is cancelled, when its decode ends or its ring is
aborted, only if no context left in the decoder, nor the decode waiting next
at ``s_fe_job``, needs it.

Decisions and output
~~~~~~~~~~~~~~~~~~~~

The decision memory has one ownership flag per region. A region's flag is
raised when a decode in it starts its first variable-node pass or first
layer, and it drops only with ``kl_output``'s release of that region, which
``kl_output`` gives for every decode that it takes, with or without a result
write. A context's first variable-node pass or first layer waits until its
region's flag is down, and a decode alone waits for both. A region-1 decode
that ends first and waits for its partner's result so keeps its decisions
however long the result writes take. ``kl_output`` takes decodes in the order the
frontend filled them, with ``region`` and ``pair``, reads a region-1 decode's
decisions at the region offset and releases its own region (``pair`` set) or
both regions (a decode alone) on ``dec_release``. A region-1 decode that ends
first keeps its decisions in its region until its result has been read.

A pair member whose fill failed or was aborted passes through to
``kl_output`` with its status, in its place. Its partner decodes alone but
keeps its region, offsets and region flag, because the other region of the
half may hold an older codeword that it must never read.

Budgets of a pair
~~~~~~~~~~~~~~~~~

.. list-table:: Short default code (GF(4), rate 1/2, 8 x 16, Z = 64, 1,024 symbols, 2,560 edges)
   :header-rows: 1

   * - item
     - figure
   * - flooding pass
     - 160 step cycles and a drain of about 20
   * - flooding iteration
     - about 360 cycles for one decode, and about 360 for both decodes of a
       pair
   * - layered layer
     - about 20 step cycles
   * - layered drain
     - d + 14 cycles, 19 at the code's row degree of 5, inside the other
       decode's layer of 20 step cycles
   * - pair fill
     - about 700 cycles (about 360 a member at E = 1,024 and m = 2), hidden
       behind the decode of the pair before from about two iterations on
   * - back-to-back throughput with ``CTRL.PAIR`` set
     - (2X - 1) / X times that with it clear when both decodes run X
       iterations (1.5 at two, 1.75 at four, 1.95 at twenty), and about 1.4
       to 1.5 times at the four-iteration point, where the counts differ,
       from 2 E[max(X_A, X_B)] passes a pair against 2 (2 E[X] - 1) for two
       decodes alone

The targets stay those of the default profile, which is not short and
never pairs. For the short default code the project reports, with
``CTRL.PAIR`` clear and set, flooding and layered, the throughput of
back-to-back decodes at the lowest point where the model averages four
iterations or fewer, the latency of a pair at 20 iterations, the lane
activity and the set loads a job, beside the model's estimate.

Budgets as measured
-------------------

Every figure below was measured on the release RTL (commit af7e837). The
README gives the figures of the current RTL.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - target or plan
     - measured by
   * - latency, descriptor fetch to completion, 20 iterations
     - 14,844 cycles
     - at most 18,500
     - ``make test`` (``top_targets``)
   * - throughput, back-to-back decodes, default profile at 5.75 dB
     - 339.9 Mb/s at 3.83 iterations a job
     - at least 150 Mb/s
     - ``make test`` (``top_targets``)
   * - check-node lane activity
     - 1.031 x edges x iterations
     - at most 1.05
     - ``make test`` (``top_targets``)
   * - table loads in steady state
     - 0 a job
     - 0
     - ``make test`` (``top_targets``)
   * - cells at the default build
     - 1,666,549, with 18,501 clock gates and 482,689 lane table flops
     - about 1.3 M (over, because of the lane table copies)
     - ``make synth``
   * - worst setup slack at the slow corner, default build
     - +225 ps by the layout estimate, +48.1 ps with ideal clocks and
       unbuffered wires
     - 0 or more
     - ``make synth``
   * - worst slack of the reduced build's layout, extracted
     - setup +492.9 ps at WC, hold -3.95 ps at BC on four SRAM data pins
     - 0 or more
     - ``make pnr``
