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
follow from ``LANES``, ``EDGES`` and ``MSG_W`` (table sizes and offsets,
memory depths). Every unit includes both.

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

A client must never hold ``rdata_ready`` low while it waits for other DMA
traffic, because a stalled R channel would stop every client. In the
frontend this means the HARQ read of a job finishes before its sample read
is issued.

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

``kl_regs_jobq`` keeps four in-flight entries. The entry number is the job
tag. Dispatch is one set of shared fields with a valid/ready pair per unit.
Each unit returns a completion with the tag on its own valid/ready port.
``kl_regs_jobq`` holds completions until the ring's records can be written
in order, and overrides the status with ``ABORTED`` for a job whose ring was
aborted while it was in flight. It computes T, the circular buffer length,
before dispatch.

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
a load is overwriting it. Every copy of a slot's tables (lane banks and the
frontend's working tables) is tagged with slot and generation, and a copy
is dropped when its slot becomes busy.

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
