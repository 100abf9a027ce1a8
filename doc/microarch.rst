Keady-VPU microarchitecture
===========================

This document describes how the units of ``kdy_vpu`` are built and what
passes between them. What is visible at the top-level ports is specified in
the interface specification (``interface.rst``); where the two differ, the
interface specification decides.

Every unit runs on ``clk_i`` and resets asynchronously on ``rst_ni`` low.
Widths and encodings come from three include files in ``rtl/include``:
``kdy_cfg.vh`` (sizes), ``kdy_isa.vh`` (RVV 1.0 encodings and CSR numbers) and
``kdy_uop.vh`` (pipes, operations, the issue bus layout and port indices).
The FP pipe, the permute pipe and the dispatch decoder add encodings of their
own in ``kdy_fpu.vh``, ``kdy_prm.vh`` and ``kdy_dsp.vh``. These files hold
localparams only and are included inside each module body. The FP pipe's
issue, fetch and execute stages include ``kdy_fpu_eg.vh``, which holds
the function they share (``source_eg``, the EG of a micro-op in an
operand).

Element groups
--------------

An element group (EG) is 128 bits. Register ``r`` holds EG ``2r`` and
``2r+1``, so the EG address ``g`` is six bits. The register file places EG
``g`` in bank ``g mod 4``, row ``g / 4``. A register group of ``n`` EGs
starting at register ``r`` covers EG addresses ``2r`` to ``2r+n-1``.
Fractional LMUL and mask operands cover one EG when the operand fits in
128 bits and two otherwise.

Body EGs. The body of an instruction is the element range
``[vstart, evl)``, where ``evl`` is ``vl`` except for whole-register and mask
memory instructions. An EG of the destination is a body EG when it holds at
least one body element. A mask destination has one body EG per 128 body bits.

Write rule. A pipe writes each body EG of its destination exactly once, with
its final value, through the register file's write port. The write carries
byte enables on exactly the bytes that change (active body elements, and for
mask destinations the body bits merged with the old value). A body EG whose
elements are all masked off is still written, with every byte enable low,
except for a mask destination, whose write enables every byte that holds a
body bit.
Destination progress advances on that write. EGs outside the body are never
written.

Instruction flow
----------------

Dispatch (``kdy_dsp``) holds the 8-entry queue. The head is decoded and
checked, and the result is registered in the issue stage. The issue stage
fires (``dsp_iss_valid``) when the gate is open:

* the response queue, the in-flight table and the target pipe have room,
* no memory instruction is in translation,
* no trap is pending,
* for a vector CSR or ``kdypf`` access, the in-flight table is empty, and
  for sfence.vma the store table is empty as well.

The issue stage has no ready input, because the gate already holds every
resource. An instruction that fires is consumed in the same cycle by the
sequencer and by its pipe. Instructions that need no pipe (vset, CSR access,
sfence.vma, illegal instructions and instructions with an empty body) carry
their final response on ``dsp_iss_rsp_*``.

Dispatch details:

* The queue head is held in a register, which the decoder reads, so decode
  does not start behind the queue's read mux.
* An instruction takes two cycles from the dispatch port to the issue
  stage. The instruction behind a vset is decoded against the new vtype
  and issues in the next cycle.
* PIPE_NONE instructions need room in the response queue only.
* A trap response carries tval on ``dsp_iss_rsp_data``; the VSTART field
  and ``dsp_iss_rsp_vstart`` carry vstart as it was before issue.
* Kill does not clear the translation-busy flag. A memory instruction with
  an empty body never reaches the address check.
* vlm.v and vsm.v use EMUL 1 (two EGs) for their register group.

The decoder is built from two modules. ``kdy_dsp_dec_opv`` decodes the
funct6 tables of the OPI, OPM and OPF formats into the instruction class, the
integer operation and the operand shapes. ``kdy_dsp_dec`` decodes
configuration, memory and system instructions over that result, maps the
class to a pipe and derives the memory fields. The class, shape and FP width
codes are kept in ``kdy_dsp.vh``, which the legality check also includes.

The FP width code tells the legality check (``kdy_dsp_chk``) at which SEWs
an FP instruction is legal. An FP instruction at any other SEW, or issued
while frm holds 5 to 7, gets an illegal-instruction response like every other
failed check, so it changes no state.

.. list-table::
   :header-rows: 1

   * - FP width code
     - Instructions
     - Legal SEW
   * - ``KDY_DSP_FP_SEW``
     - single-width arithmetic, compares, reductions, vfmerge, vfmv, the FP
       slides, and the conversions whose FP operand has EEW SEW
     - 16, 32, 64
   * - ``KDY_DSP_FP_WIDE``
     - vfwcvt.f.x.v, vfwcvt.f.xu.v, vfncvt.x.f.w, vfncvt.xu.f.w,
       vfncvt.rtz.x.f.w and vfncvt.rtz.xu.f.w, whose FP operand has EEW
       2 x SEW
     - 8, 16, 32
   * - ``KDY_DSP_FP_BOTH``
     - widening arithmetic, vfwredusum, vfwredosum, vfwcvt.f.f.v,
       vfncvt.f.f.w and vfncvt.rod.f.f.w
     - 16, 32
   * - ``KDY_DSP_FP_BF16``
     - vfwcvtbf16.f.f.v and vfncvtbf16.f.f.w
     - 16

The wide operand of a widening or narrowing instruction has EEW 2 x SEW and
EMUL 2 x LMUL at every SEW, so the EMUL, alignment, overlap and two-EEW
rules apply to the binary16 and 8-bit forms without a case of their own. A
widening or narrowing conversion at SEW 64 or with a wide EMUL above 8 is
illegal through those rules.

AES instructions arrive on the major opcode OP-VE (1110111), which
dispatch accepts exactly as it accepts OP-V. ``kdy_dsp_dec`` decodes the
cells of the AES table by funct3 (010 only), funct6 and, under funct6
101000 and 101001, bits 19 to 15, into ``KDY_ALU_AESEF`` to
``KDY_ALU_AESKF2``. Any other OP-VE word, and any AES word with vm = 0, has
no decode and gets an illegal-instruction response. The AES forms take the
operand shapes of a single-width instruction in the integer pipe, with
these differences:

.. list-table::
   :header-rows: 1

   * - Form
     - vs2 shape
     - OPSRC
     - vd read (S3)
   * - .vv (vaesef, vaesem, vaesdf, vaesdm)
     - SEW, aligned to LMUL
     - vv
     - yes (state)
   * - .vs (the four rounds and vaesz)
     - one EG, EG 0 of the register, outside the vd group
     - vx
     - yes (state)
   * - vaeskf1.vi
     - SEW, aligned to LMUL
     - vi
     - no
   * - vaeskf2.vi
     - SEW, aligned to LMUL
     - vi
     - yes (older round key)

The .vs key uses ``KDY_DSP_SHAPE_ELEM`` with the overlap check forced on,
so the check stage rejects a vs2 inside the vd group with its existing
overlap function and reports an S2 count of one EG. The check stage also
rejects any SEW other than 32. LMUL 1/4 and 1/8 need no rule of their own,
because vtype is illegal at SEW 32 with either. The issue stage traps an AES
instruction whose live vl or vstart is not a multiple of 4, as it traps a
reduction with a non-zero vstart, because a CSR write or a fault-only-first
trim just ahead can still change both. The round number of the key
schedule reaches the pipe as the zero-extended uimm in bits 3 to 0 of
SCALAR.

Each class is decoded once, in the decoder. The issue stage registers the
class flags below with the rest of the decode result, so nothing after the
issue register decodes the instruction word again.

.. list-table::
   :header-rows: 1

   * - Decoder output
     - Set for
     - Used by
   * - ``dec_late``
     - every OPF instruction, the scalar results below, and the fixed-point
       instructions that can set vxsat (vsaddu, vsadd, vssubu, vssub, vsmul,
       vnclipu, vnclip)
     - the sequencer, as ``KDY_ISS_RSP_LATE``
   * - ``dec_fp_red``
     - the OPFVV reductions (vfredusum, vfredosum, vfredmin, vfredmax,
       vfwredusum, vfwredosum)
     - the sequencer, as ``KDY_ISS_FP_RED``
   * - ``dec_scalar_res``
     - vmv.x.s, vcpop.m, vfirst.m and vfmv.f.s
     - the issue stage, which gives these a scalar response and sends them to
       the pipe even with an empty body
   * - ``dec_whole_move``
     - vmv1r.v, vmv2r.v, vmv4r.v and vmv8r.v
     - the issue stage, which sets the element count from the register count

The sequencer (``kdy_seq``) allocates a response-queue slot for every
issued instruction and an in-flight entry (ID with wrap bit, ``seq_iss_id``)
for every instruction with a pipe. It routes the fire to the pipe as
``seq_alu_valid``, ``seq_ldu_valid``, ``seq_stu_valid`` and ``seq_adr_valid``
(memory instructions go to the address check and to their load or store
unit). Every pipe takes the issue bus ``dsp_iss_bus`` and ``seq_iss_id`` in
that cycle.

Responses leave the response queue in program order, each once it is final.
Arithmetic is final at issue (``KDY_ISS_RSP_LATE`` low), memory instructions
when the address check reports the translation outcome, and late responses
(fixed point and FP, later) when their pipe reports done.

Issue bus
---------

``dsp_iss_bus`` is ``KDY_ISS_W`` bits wide. Fields are named ``KDY_ISS_*`` in
``kdy_uop.vh`` and are read as ``bus[KDY_ISS_X +: width]``.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - PIPE
     - 3
     - ``KDY_PIPE_*``
   * - OP
     - 7
     - ``KDY_ALU_*`` for the integer pipe
   * - OPSRC
     - 2
     - vv, vx or vi
   * - VD, VS1, VS2
     - 5 each
     - register numbers from the instruction
   * - VM
     - 1
     - instruction bit 25 (1 = unmasked). For vadc, vsbc, vmerge and the
       carry forms of vmadc and vmsbc, VM low means v0 supplies carry or
       select, and every body element is active.
   * - SEW, LMUL
     - 2, 3
     - vtype snapshot (SEW as 0 to 3 for 8 to 64 bits)
   * - VL, VSTART
     - 9, 8
     - snapshot at issue
   * - VXRM, FRM
     - 2, 3
     - snapshot at issue
   * - SCALAR
     - 64
     - x[rs1] or f[rs1] for vx and vf forms, the immediate already extended
       for vi forms (sign-extended simm5, or zero-extended uimm5 for shifts),
       the base address for memory instructions
   * - RS2
     - 64
     - x[rs2] (stride)
   * - DST_V, DST_BASE, DST_CNT, DST_MASK
     - 1, 6, 5, 1
     - destination group: first EG, EG count (1 to 16), mask layout
   * - S1_*, S2_*, S3_*
     - 1, 6, 5 each
     - vector sources vs1, vs2 and vd-as-source (store data, old mask
       destination), each with first EG and EG count
   * - V0_V
     - 1
     - v0 is read as mask, carry or select
   * - MEM_EEW, MEM_MODE, MEM_NF, MEM_ST, MEM_EVL
     - 2, 3, 3, 1, 9
     - memory element width, ``KDY_MEM_*``, fields minus one, store, and
       the effective vl
   * - PRIV, SUM, MXR, XLATE, ASID
     - 2, 1, 1, 1, 16
     - access context from the dispatch port
   * - RSP_LATE
     - 1
     - the response waits for the pipe's done
   * - FP_RED
     - 1
     - an FP reduction (permute pipe on the FP lanes)
   * - INSN
     - 32
     - the instruction

Scoreboard
----------

The in-flight table has eight entries, allocated and freed in program order.
Each entry records the destination group, the three vector sources and the
v0 source, each with a progress counter, and a done bit. Destination
progress counts the EGs from the group start whose single final write is
done. For a segment load it counts rows instead: row ``j`` is EG ``j`` of
every field, and the entry keeps a row mask (field EGs minus one, from
nf, EEW, SEW and LMUL). Because each field spans a power of two EGs and the
group is aligned to it, the low bits of an EG number give its row, and an
EG of the group is unwritten when its row is at or above the progress.
Source progress counts the EGs from the source group start that the
instruction will never read again. A pipe reports new progress values on its
update ports, and the table takes them at the clock edge of the update.
Done sets every counter to its end. Entries free from the oldest once done.

Check ports. A pipe asks whether it may read or write one EG on behalf of
one in-flight ID. The answer is combinational and looks only at entries
older than that ID:

* read of EG ``g``: every older entry whose destination covers ``g`` has
  destination progress past ``g``,
* write of EG ``g``: the read condition, and every older entry that reads
  ``g`` through any source has source progress past ``g``.

.. list-table::
   :header-rows: 1

   * - Port
     - User
   * - 0, 1, 2
     - integer pipe sources A (vs2), B (vs1), C (old vd)
   * - 3
     - integer pipe v0 (mask EG)
   * - 4
     - integer pipe write
   * - 5
     - load unit write
   * - 6
     - store unit data read
   * - 7, 8
     - address check v0 low and high EG
   * - 9
     - address check index EG of an indexed access

Each port is ``chk_valid``, ``chk_id`` (4 bits), ``chk_eg`` (6 bits) and
``chk_write`` into ``kdy_seq``, and ``chk_ok`` back, packed as vectors with
port ``p`` at ``[p*w +: w]``.

Registered answers. For one ID, EG and direction the answer can only change
from blocked to allowed. Older entries only make progress, an entry that is
allocated later is younger and never counts, and a kill flushes only the
dispatch queue, so no in-flight entry is removed. An allowed answer
therefore stays allowed until the requester uses it, while a blocked one
can turn at any cycle and must be asked again. The requesters below keep
the answer in a register and request from it, so no path runs from
``chk_ok`` to their read or write request in the same cycle. The register
holds the answer for exactly one ID and EG, which are also registered, and
the port asks in each cycle about the EG that will stand there in the next
one.

.. list-table::
   :header-rows: 1

   * - Port
     - Answer register
     - The port asks about
   * - 4
     - ``w_ok_q``, for the integer pipe's write register
     - the held result while its answer is blocked, otherwise the result
       that can load next (see the integer pipe's write stage)
   * - 5
     - ``wr_ok_q``, for ``wr_eg_q`` of ``wr_id_q`` (the write queue's head)
     - the head while its answer is blocked, otherwise the second entry, or
       the EG that the next push is expected to carry (``pred_eg_q``). The
       answer for an expected EG is kept only if the push carries exactly
       that ID and EG
   * - 6
     - ``gat_ok_q``, for ``gat_rd_eg_q`` of ``gat_id_q``
     - the line's next EG (``gat_nx_eg_q``) while the answer is allowed,
       ``gat_rd_eg_q`` while it is blocked, and the next line's first EG
       (``pre_eg_q``) once the line has no read left. ``pre_eg_q`` is
       looked up a cycle ahead from the store table, or from the request
       itself when no other line waits
   * - 7, 8
     - ``ok_seen_q``, one bit per v0 EG
     - EG 0 and EG 1 of v0, each until it is allowed
   * - 9
     - ``f_ok_q``, for ``f_abs_q``
     - the first index EG, found at issue, in the cycle the walk starts,
       then the next index EG (``f_abs_next_q``) while the answer is
       allowed and ``f_abs_q`` while it is blocked

   * - 14
     - the answer flag of the FP pipe's write-stage head
     - the head while its answer is blocked, otherwise the next result
       (see the FP pipe's write stage)

The source reads of the integer, FP and permute pipes (ports 0 to 3, 10 to
13 and 15 to 17) and the permute pipe's write (port 19) still request in
the cycle of their answer.

A requester that loses bank arbitration keeps its allowed answer and
discards the one it got for the next EG. The cost is one cycle each time
an answer was blocked, because the read follows the cycle in which the EG
became allowed. Behind a producer that writes one EG per cycle, the store
unit falls one cycle behind once and then keeps the rate, because it asks
about each EG in the cycle it reads the one before. A masked memory
instruction spends one more cycle waiting for v0, and a load write whose
push carries another EG than ``pred_eg_q`` one more cycle before its
request. ``kdy_chk_hold_sva``, bound once per registered port, recomputes
the check from the in-flight table for every request that uses a
registered answer.

Progress and completion ports into ``kdy_seq``:

.. list-table::
   :header-rows: 1

   * - Ports
     - Meaning
   * - ``alu_dst_upd_valid``, ``_id``, ``_prog`` (5)
     - new destination progress of one entry, from the integer pipe
   * - ``ldu_dst_upd_valid``, ``_id``, ``_prog``
     - the same from the load unit
   * - ``alu_src_upd_valid`` (4), ``_id``, ``_prog`` (4 x 5)
     - new source progress, one valid per source slot (S1, S2, S3, V0)
   * - ``stu_src_upd_valid``, ``_id``, ``_prog``
     - store data source (S3)
   * - ``adr_src_upd_valid`` (4), ``_id``, ``_prog`` (4 x 5)
     - address check sources (V0, and S2 for the index group)
   * - ``alu_done_valid``, ``_id``, ``_vxsat``
     - integer pipe finished an instruction
   * - ``ldu_done_valid``, ``_id``
     - load unit finished an instruction
   * - ``stu_done_valid``, ``_id``
     - store unit handed the last write data of an instruction to the AXI
       master
   * - ``adr_xlt_done``, ``_id``, ``_trap``, ``_cause`` (5), ``_tval`` (64),
       ``_elem`` (8), ``_trim``
     - translation outcome of the memory instruction; ``_trim`` means a
       fault-only-first load trimmed vl to ``_elem``

The sequencer exports ``seq_rq_room``, ``seq_ift_room``, ``seq_ift_empty``,
``seq_idle`` and ``seq_vxsat_set``.

FP lanes. The in-flight table marks FP-pipe instructions and FP reductions
(``KDY_ISS_FP_RED``). ``fpu_age_ok`` is high when no unfinished FP reduction
is older than ``fpu_age_id``, and ``prm_age_ok`` when no unfinished FP-pipe
instruction is older than ``prm_age_id``, so a reduction starts after the
older FP work has left the lanes and FP work waits only for older
reductions. ``fpu_done`` and ``prm_done`` finish the entries of those pipes.

Register file
-------------

``kdy_vrf`` has four banks of 16 rows by 128 bits in flops, each with one
read and one write port and byte enables. Requesters present an EG address
and get a combinational grant. Read data is registered and valid in the
cycle after the grant. A write is performed at the edge that ends its grant
cycle.

.. list-table::
   :header-rows: 1

   * - Requester
     - Index
   * - integer pipe source A, B, C
     - read 0, 1, 2
   * - store unit data
     - read 3
   * - address check index
     - read 4
   * - FP pipe source A, B, C
     - read 5, 6, 7
   * - permute pipe source A, B, C
     - read 8, 9, 10
   * - integer pipe result
     - write 0
   * - load unit writeback
     - write 1
   * - FP pipe result
     - write 2
   * - permute pipe result
     - write 3

Reads are arbitrated round robin per bank. Each bank arbiter keeps a mask of
the ports above its last winner and grants the lowest masked request, or the
lowest request when no masked port asks. Both choices are OR trees that run
in parallel, so the grant does not ripple through the eleven ports behind the
scoreboard check. One rule comes ahead of the turn order: a read of a
pipe's old destination (port 2 of the integer pipe, port 7 of the FP pipe)
masks the same pipe's source reads (ports 0 and 1, or 5 and 6) on its
bank. The bank that answers each granted read is held one-hot, and
the returned data passes a single AND-OR level on its way to the pipes.

On writes, the execution pipes (integer, FP and permute) win a bank over
the load unit, unless the load unit has lost that bank for
``KDY_VRF_WR_AGE`` cycles in a row. Among themselves they take turns through
the same round-robin arbiter (``kdy_vrf_rrarb``) as the reads, and a cycle
that the load unit wins leaves their turn order unchanged. ``vrf_v0`` is the 256-bit content of v0,
updated at the edge of any write to EG 0 or 1.

The per-bank write signals ``bank_wr_en[b]``, ``bank_wr_row[4b +: 4]``,
``bank_wr_data[128b +: 128]`` and ``bank_wr_be[16b +: 16]`` inside
``kdy_vrf`` are the observation point for testbench monitors. Every write,
including one with all byte enables low, appears there exactly once.

A read granted in the cycle of a write to the same row returns the old
data. A read waits at most three cycles for its bank, not counting the
cycles a pipe's source read loses to its own old-destination read, a pipe
write at most one, and a load write at most ``KDY_VRF_WR_AGE`` cycles. The age count
restarts when the load unit wins the bank or stops asking for it.

Integer pipe
------------

``kdy_alu`` holds the execute stage (operand select, mask bits, lanes and
byte enables) and instantiates the rest of the pipe:

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``kdy_alu_queue``
     - issue decode, the two-entry pipe queue and the execute slot, which
       steps through the micro-ops and holds their controls
   * - ``kdy_alu_dec``
     - issue decode into the lane operation, the mode bits
       (``KDY_ALU_M_*``) and the body in micro-op numbers
   * - ``kdy_alu_fetch``
     - operand fetch and queue, one per source (A, B, C)
   * - ``kdy_alu_widen``
     - operand widening and the scalar repeat
   * - ``kdy_alu_lane``
     - one 64-bit lane
   * - ``kdy_alu_mask``
     - mask result collector
   * - ``kdy_alu_wb``
     - the rounding stage, the multiplier, divider and AES paths and the
       write register
   * - ``kdy_alu_round``
     - fixed-point rounding and saturation
   * - ``kdy_alu_narrow``
     - narrowing assembly
   * - ``kdy_alu_srcprog``
     - source progress reports

The pipe walks the body EGs of the head instruction in order. For
each source it fetches the EG into its operand queue as soon as the check
port allows it and the bank is granted, so two sources on the same bank
sequence settle into a one-cycle skew. The lanes take a micro-op when its
operands are present, and the result is written once the write check port
allows it. From the cycle after a source's producer has written the EG, the
dependent result is written within three cycles when there is no conflict.

Mask destinations (compares, vmadc, vmsbc) collect result bits for one mask
EG, fetch the old destination EG once through source C, merge, and write the
EG once.

Each fetch path keeps its next EG address in a register, computed a cycle
ahead, and the execute stage copies the controls of its slot into registers
when it enters the slot, so neither the slot select nor an address adder
sits in front of the scoreboard check, the bank arbiter or the lanes. The
operand part selects of widening instructions are loaded from the next value
of the micro-op counter into registers of their own, and the source SEW and
the widening flag of B with the slot controls, so neither the counter's
fan-out nor the mode decode sits in front of the operand muxes.

The pipe takes its sources from OP, OPSRC and VM: vs2 except for vmv.v.*
and vmerge with VM set, vs1 for .vv forms except vzext, vsext and the
VXUNARY0 forms of Zvbb (vbrev8, vrev8, vbrev, vclz, vctz, vcpop), and the
old destination for mask results and multiply-adds, reported as the S3
slot. vzext and vsext read each source EG once and use it for every
destination EG it feeds. The queues of vs2 and vs1 hold three EGs and the
queue of the old destination four (see the FP pipe for why). Each shifts down
by one entry at every pop, so its head is always entry 0 and no pointer decode
sits between the queue and the lanes. The last write
of an instruction raises ``alu_done`` instead of a destination update, and
source progress is reported one cycle after each grant. Every instruction
sent to the pipe has a non-empty body.

Widening and narrowing. The lanes always work at the wider SEW (the lane
SEW). A widening instruction steps through its destination EGs, and each
narrow source EG feeds two of them, low half first. A narrowing instruction
steps through the EGs of its wide source (vs2) and passes the rounding
stage, after which ``kdy_alu_narrow`` holds the low half of each destination EG until the high half arrives, so
the destination EG is written once. vs1 of a narrowing instruction is read
one EG for every two micro-ops, like a widening source. Because a
destination EG is written only after every source EG that feeds it has been
read, the overlaps that RVV 1.0 permits (a narrowing destination on the low
part of vs2, a widening destination whose high part holds the source) need
no further interlock.

Result paths. A micro-op leaves the execute stage on one of five paths,
which meet at the write register (``kdy_alu_wb``):

.. list-table::
   :header-rows: 1

   * - Path
     - Operations
     - Cycles from execute to the write register
   * - direct
     - single-width, widening and mask operations
     - 1
   * - rounding stage (``kdy_alu_round``)
     - saturating and averaging adds, scaling shifts and every narrowing
       instruction
     - 2
   * - multiplier (``kdy_mul``)
     - every multiply, multiply-add and vsmul
     - ``KDY_MUL_LAT`` + 2 = 6 (an operand register, then the multiplier), one EG per cycle
   * - divider (``kdy_div``)
     - vdiv, vdivu, vrem and vremu
     - see below, one EG at a time
   * - AES (``kdy_aes``)
     - vaesef, vaesem, vaesdf, vaesdm, vaesz, vaeskf1 and vaeskf2
     - 3 (stage 1, stage 2, then the write register), one EG per cycle

The execute stage sends a micro-op into a path only when no other path holds
a result, so results reach the write register in micro-op order and each
instruction's writes stay in destination order. The write register therefore
picks its data by the valid flag of the path that holds a result, and the
write grant and the scoreboard check only enable it. A change of path costs
the drain time of the old path. The pipe executes its instructions in order,
so independent integer work behind a divide waits until the divide's last EG
has been handed to the write register. A multiplier result that finds the
write register busy freezes every multiplier stage (``mul_hold``) and the
execute stage stops feeding it.

A pipe queue slot stays valid until the last write of its instruction
retires it. A result of the other slot's instruction can enter the
rounding stage or the multiplier while that write still waits, so the
execute stage can turn back to a slot it has already stepped. Each slot
therefore has an open flag (``pq_open_q``), set when the slot is filled and
cleared at its last micro-op, and the execute stage steps only an open
slot. The FP pipe has the same guard, a flag per slot (``pq_issued_q``)
that is set at the last micro-op and cleared when the slot is filled.

AES rounds. The AES path (``kdy_aes``) is a fifth result path beside the
multiplier and the divider. Its micro-ops take the state from the head of
the old-destination queue C, as the multiply-adds do (``KDY_ALU_M_CSRC``,
set by every AES operation except vaeskf1), the key from the head of queue
A, and the round number from bits 3 to 0 of the repeated scalar. Queue B is
not used. One micro-op enters per cycle while the path is not held, so
every form writes one EG per cycle when state and keys are in registers.
Destination EGs are written in micro-op order, each after its own state EG
was read, so vd = vs2 in a .vv form needs no interlock. Byte enables are
those of an unmasked SEW 32 instruction.

A .vs form sets ``KDY_ALU_M_KEEP_A``. Its A walk fetches EG 0 of vs2 once,
the entry stays at the head of queue A until the last micro-op pops it, and
the pipe reports no source progress for it, so vs2 counts as read only at
``alu_done``.

The path rule covers AES in both directions. The execute stage sends an AES
micro-op only while the rounding stage, the multiplier and the divider hold
nothing, and sends a micro-op to any other path only while the AES path
holds nothing (``aes_busy``). A stage-2 result that finds the write register
busy holds both stages (``aes_hold``) and the execute stage stops feeding
them. While stage 2 holds a result, write check port 4 shows that result.

The AES path has two stages. Stage 1 registers the operation, the
mapped round number, the state EG and the key EG, and runs 16 S-boxes from
those registers. Decryption feeds the S-boxes through InvShiftRows and
encryption sends their outputs through ShiftRows, both as wiring, and
vaesz.vs passes the state unchanged. Stage 2 applies MixColumns or
InvMixColumns and the round key in each instruction's order: vaesem adds
the key after MixColumns and vaesdm before InvMixColumns. InvMixColumns is
a multiply by (05 00 04 00) followed by the same MixColumns circuit. The
result goes from the stage 2 registers straight into the write register.

Each S-box does the forward or the inverse transform around one inversion
in GF(((2^2)^2)^2). The inverse affine map sits on the input and the
forward affine map on the output, each merged with the change of basis,
where x maps to the root 0x6B and lambda is 0x9. ``scripts/aes_tower_maps.py``
derives the four maps and checks the S-box they give against the inverse
and affine map for every input. The key schedule uses the four S-boxes of
column 3. On the way into stage 1, word 3 of the key replaces word 3 of the
state, and for vaeskf2 the older round key (vd) replaces the key, so no mux
sits in the S-box stage. Stage 2 rotates the S-box word (SubWord and
RotWord commute), adds Rcon from the mapped round and chains the four
words. Odd vaeskf2 rounds skip the rotation and Rcon.

Synthesized alone at the slow corner, the integer pipe with its
multiplier, divider and AES path measured 8,488.0 µm² and +179.6 ps against
7,567.6 µm² and +137.4 ps for the release 1.2 tree, and dispatch 1,185.8 µm²
against 1,181.4 µm², so the AES cost in the two units is 924.8 µm² of the
1,500 µm² that the architecture allows. These figures come from ``make
synth-unit UNIT=kdy_alu UNIT_FILES="rtl/alu/alu.f rtl/arith/arith.f
rtl/mul/mul.f rtl/div/div.f rtl/aes/aes.f" UNIT_SDC=syn/kdy_unit.sdc
UNIT_AREA=9000`` and the dispatch command below. The AES path alone takes
784.3 µm² in ``make synth``, and its S-box stage has +428.7 ps there.

The write register takes its scoreboard answer a cycle ahead and keeps it
in a flag of its own (``w_ok_q``), so the write request is ``w_valid_q``
and that flag, and no path runs from ``alu_chk_ok`` to the register file.
While the register holds a result whose answer was no, write check port 4
shows that result and the flag is loaded again every cycle. Otherwise the
port shows the result that can load next, picked by the registered valid
flags of the paths: the rounding stage, the last multiplier stage, the
divider, or else the execute stage, whose destination EG the pipe queue
keeps in a register (``x_dst_eg_q``) so that no adder sits in front of the
port. An answer of yes stays true until the write, because the check looks
only at older entries and they only make progress. A result that waits for
an older reader or writer is written one cycle after the progress that
allows it, and a run of allowed results still writes one EG per cycle.

The rounding stage adds the rounding increment of every element, chosen by
the vxrm snapshot from the kept LSB, the half bit and the bits below it, and
then replaces saturated elements by the limit of their result width. For
the averaging adds the execute stage computes the sum with one extra top
bit and halves it. For vnclip and vnclipu it checks the narrow range after
rounding. ``vxsat`` of an instruction is the OR over its active elements
and is reported with ``alu_done``.

Divider timing. The divider computes only the active elements of an EG, one
at a time, with a radix-4 recurrence of SEW/2 steps. An element takes
SEW/2 + 2 cycles, and an EG takes that for each active element plus three
cycles (hand-over, drain and result). An unmasked vdiv.vv at LMUL 8 with
vl = VLMAX therefore takes:

.. list-table::
   :header-rows: 1

   * - SEW
     - Cycles per element
     - Cycles per EG
     - Cycles for 16 EGs
   * - 8
     - 6
     - 99
     - 1,584
   * - 16
     - 10
     - 83
     - 1,328
   * - 32
     - 18
     - 75
     - 1,200
   * - 64
     - 34
     - 71
     - 1,136

The ``div_m8_cycles`` test of ``make test`` measures these from dispatch to
the last write, which adds the fetch and write cycles of the pipe.

Bit manipulation
~~~~~~~~~~~~~~~~

The Zvbb instructions run in the integer pipe. The single-width ones are
decoded with the operand shapes of vand and the widening vwsll with those of
vwaddu.vv, so the sequencer, the scoreboard and the register file see an
ordinary integer instruction, and the legality check applies the alignment,
v0, SEW and overlap rules with no case of its own. ``kdy_dsp_dec_opv``
decodes them by funct3, funct6 and, in VXUNARY0, vs1:

.. list-table::
   :header-rows: 1

   * - Instruction
     - Encoding
     - Operation
   * - vandn.vv, vandn.vx
     - OPIVV, OPIVX, funct6 000001
     - ``KDY_ALU_ANDN``
   * - vror.vv, vror.vx
     - OPIVV, OPIVX, funct6 010100
     - ``KDY_ALU_ROR``
   * - vrol.vv, vrol.vx
     - OPIVV, OPIVX, funct6 010101
     - ``KDY_ALU_ROL``
   * - vror.vi
     - OPIVI, funct6 010100 and 010101
     - ``KDY_ALU_ROR``
   * - vwsll.vv, vwsll.vx, vwsll.vi
     - OPIVV, OPIVX, OPIVI, funct6 110101
     - ``KDY_ALU_WSLL``
   * - vbrev8.v, vrev8.v, vbrev.v
     - OPMVV 010010, vs1 01000, 01001, 01010
     - ``KDY_ALU_BREV8``, ``KDY_ALU_REV8``, ``KDY_ALU_BREV``
   * - vclz.v, vctz.v, vcpop.v
     - OPMVV 010010, vs1 01100, 01101, 01110
     - ``KDY_ALU_CLZ``, ``KDY_ALU_CTZ``, ``KDY_ALU_CPOP``

The RVV 1.0 instructions that share these funct6 values under another funct3
or vs1 keep their decode. OPIVI 000001 and the VXUNARY0 vs1 values 01011,
01111 and 10000 and above stay illegal. Bit 26 of vror.vi is the top bit of
its 6-bit amount. The check stage sizes every other immediate at five bits,
so ``kdy_dsp`` places that bit in bit 5 of the scalar operand on the issue
bus.

In the lane, vandn inverts B at the result select. A rotate uses both
directions of the shifter at once. For vror the right shifter takes the
amount n and the left shifter (SEW - n) mod SEW, vrol swaps the two, and the
result is the OR of both. The amount is the low log2(SEW) bits of the element,
as for the shifts. vrev8 takes byte ``i XOR (SEW/8 - 1)`` of the element into
byte ``i``, vbrev8 mirrors the bits of each byte, and vbrev is vbrev8 applied
to the vrev8 result.

The counts share one tree per lane. Each byte first gives its own count,
which for vcpop is its number of set bits and for vclz the number of zeros
above its highest set bit, kept only while every higher byte of the element
is zero. vctz takes the vclz count of the bit-reversed element from the
vbrev wiring. The byte counts (0 to 8) are added in pairs for SEW 16. For SEW 32 each four are compressed to a sum
and a carry word by two 3:2 rows and added, and for SEW 64 the two SEW-32
word pairs are compressed again and added, so every width ends in one add of
at most seven bits. A zero element counts eight in every byte, which gives
SEW. The count fills the low byte of the element, and the other bytes are
zero.

vwsll passes the widening operand path of vwaddu, which zero-extends each
vs2 element and each vs1 element or scalar to 2 x SEW, and the lane shifts
left at the lane SEW, which takes the low log2(2 x SEW) bits of the amount.

Every Zvbb operation takes the direct result path, so the single-width ones
write one EG per cycle at the latency of vadd, and vwsll writes one
destination EG per cycle like vwaddu.

Synthesized alone at the slow corner, the integer pipe with its multiplier
and divider measured 7,577.6 µm² and +148.0 ps of setup slack with Zvbb
(+32.1 ps by the layout estimate), against 7,350.7 µm² and +80.0 ps (+3.4 ps)
for the same tree without it, and dispatch 1,181.4 µm² against 1,179.8 µm².
The Zvbb cost in the two units is therefore 228.5 µm² of the 800 µm² that
the architecture allows. These figures come
from ``make synth-unit UNIT=kdy_alu UNIT_FILES="rtl/alu/alu.f
rtl/arith/arith.f rtl/mul/mul.f rtl/div/div.f" UNIT_SDC=syn/kdy_unit.sdc
UNIT_AREA=9000`` and ``make synth-unit UNIT=kdy_dsp UNIT_FILES=rtl/dsp/dsp.f
UNIT_SDC=syn/kdy_unit.sdc UNIT_AREA=1500``. The whole-design figure of
``make synth`` was not measured with this change.

FP pipe
-------

``kdy_fpu`` follows the integer pipe's plan. It holds the two-entry pipe
queue and the execute slot, which steps through the micro-ops of the head
instruction, and instantiates the rest of the pipe:

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``kdy_fpu_dec``
     - issue decode into the unit, the operation and the operand routing
   * - ``kdy_fpu_fetch``
     - the operand queues (``kdy_alu_fetch``) for vs2 (A), vs1 (B) and the
       old destination (C), and the source progress reports
   * - ``kdy_fpu_opnd``
     - operand routing for each unit, with the spread of narrow elements
       into their slots, the exact widening (``kdy_fpu_widen``) and the FMA
       sign flips
   * - ``kdy_fpu_exec``
     - the operand stage and its tags, and the reduction port, with the
       lanes, the divide sequencer, the shared divider and the write stage
       below it
   * - ``kdy_fpu_fma``
     - the fused multiply-add of one 64-bit lane
   * - ``kdy_fpu_lane``
     - the other operations of one 64-bit lane
   * - ``kdy_fpu_dseq``
     - divide and square root sequencing, one element at a time
   * - ``kdy_fpu_wb``
     - result assembly, the gather of narrow results, the old mask merge
       and the write register

The operand queues hold three EGs for A and B and four for C. The
register file takes A and B off a bank while C asks for it, so C leads the
bank walk. At LMUL 2 and above the three operands of a multiply-add start
in the same bank and settle with C two EGs ahead of the last source. A
queue makes room for a read only after its pop, so C needs the fourth entry
to sustain one EG per cycle. The widening multiply-adds read C every cycle
and A and B every other cycle, so C never has time to read ahead, and
losing its bank would cost a cycle.

A micro-op carries two elements when the instruction has a binary64
source or destination, and four elements otherwise. The lanes then hold
two 64-bit slots or four 32-bit slots, one element in the low bits of each
slot. Binary16 and 8-bit elements are spread into the slots from half or a
quarter of a source EG, and the write stage gathers the narrow results of
the micro-ops of one destination EG and writes that EG once. Each source EG
is read once and popped after its last micro-op.

.. list-table::
   :header-rows: 1

   * - Instructions
     - Elements per micro-op
     - Micro-ops per source EG
     - Micro-ops per destination EG
   * - single-width at SEW 32
     - 4
     - 1
     - 1
   * - single-width at SEW 64
     - 2
     - 1
     - 1
   * - single-width at SEW 16
     - 4
     - 2
     - 2
   * - widening from SEW 32
     - 2
     - 2 (narrow), 1 (wide)
     - 1
   * - widening from SEW 16
     - 4
     - 2 (narrow), 1 (wide)
     - 1
   * - narrowing to SEW 32
     - 2
     - 1
     - 2
   * - narrowing to SEW 16
     - 4
     - 1
     - 2
   * - vfwcvt.f.x.v and vfwcvt.f.xu.v at SEW 8
     - 4
     - 4
     - 2
   * - vfncvt to 8-bit integers at SEW 8
     - 4
     - 2
     - 4

Compares collect their bits (four per micro-op, or two), read the old mask
EG once through C and write the merged EG once, as the integer compares
do. The FMA and the element units run binary16 in the 32-bit slots, so a
single-width binary16 instruction moves four elements per cycle, and an EG
at SEW 16 takes two cycles.

The operand stage registers the operands of one micro-op for every unit.
The FMA lanes and the other lanes both take five cycles from the operand
stage, and a tag for each micro-op travels beside them, so results leave in
issue order. The write stage holds two EGs. When both are held (bank lost
or write check not yet allowed), ``hold`` freezes the operand stage, the
FMA, the other lanes and the tags. Because ``hold`` comes from registered
state only, the bank grant does not reach the enables of those stages. A
micro-op is written seven cycles after it leaves the operand queues when
nothing stalls.

The head of the write stage keeps its scoreboard answer in a flag, as the
integer pipe's write register does, so ``fpu_wr_req`` does not depend on
``fpu_chk_ok`` of the same cycle. Write check port 14 shows the head while
its answer is no, the second entry when both are held, and otherwise the
result that arrives from the lanes or the divider. A reduction step of the
permute pipe carries no ID of this pipe and leaves the port low. The answer
is loaded into the flag whenever the head is empty, waits on a no, or is
written.

FMA operands
~~~~~~~~~~~~

The pipe maps every FMA instruction onto ``a*b+c``, ``a*b`` or ``a+c`` and
flips operand signs on the way in.

.. list-table::
   :header-rows: 1

   * - Instructions
     - a
     - b
     - c
   * - vfadd, vfsub, vfrsub, vfwadd, vfwsub (also .wv, .wf)
     - vs2 (negated for vfrsub)
     - 
     - vs1 or f (negated for the subtractions)
   * - vfmul, vfwmul
     - vs2
     - vs1 or f
     - 
   * - vfmacc, vfnmacc, vfmsac, vfnmsac and the widening forms
     - vs1 or f (negated for the n forms)
     - vs2
     - vd (negated for vfnmacc and vfmsac)
   * - vfmadd, vfnmadd, vfmsub, vfnmsub
     - vs1 or f (negated for the n forms)
     - vd
     - vs2 (negated for vfnmadd and vfmsub)

Narrow sources of the widening forms are widened exactly in the operand
stage (``kdy_fpu_widen``), binary32 to binary64 and binary16 to binary32.
A signaling NaN stays signaling, so the FMA raises NV for it. A scalar that
is not NaN-boxed (bits 63 to 32 all ones at SEW 32, bits 63 to 16 at SEW 16)
is replaced with the canonical NaN (0x7fc00000 or 0x7e00) when the
instruction enters the pipe queue. This covers every .vf and .wf form,
vfmerge.vfm and vfmv.v.f.

Other operations
~~~~~~~~~~~~~~~~

Each lane has one binary64 and two binary32 element units
(``kdy_fpu_elem``) for sign injection, vfmin and vfmax, compares, vfclass,
vfmerge and vfmv.v.f, vfrec7 and vfrsqrt7. The binary32 units also run
binary16. Their results are delayed to the FMA latency. vfmin and vfmax
return the other operand when one is NaN and raise NV only for a signaling
NaN. vmfeq and vmfne are quiet compares, and the ordered compares raise NV
for any NaN. Sign injection and the moves copy NaN payloads unchanged.

With ``elem_half_i`` set, a binary32 unit reads a binary16 element from
bits 15 to 0 of its slot and ignores bits 31 to 16. The binary16 fields are
placed in the binary32 field positions, and an exponent of all ones fills
the upper exponent bits, so the classes, the NaN rules and the order of the
values are those of binary32. The magnitude compare is split at bit 15, and
only the low part decides for binary16. Results come back in bits 15 to 0
with bits 31 to 16 zero, and vfclass returns its 10-bit mask there.

vfrec7 and vfrsqrt7 normalize a subnormal input in the first cycle and look
up the estimate in the second. Every format uses the same two tables, and
the output exponent is formed with the bias of the format (15 for
binary16). A vfrec7 result with an exponent of 0 or -1 is returned as a
subnormal. An input so small that its reciprocal overflows gives infinity
or the largest finite value by frm, with OF and NX.

The tables are generated by ``scripts/gen_fpu_tables.py`` into
``kdy_fpu_est_table.v``. If you change the script, run it from the
repository root and commit both files.

Two converters per lane (``kdy_fpu_cvt``) run every vfcvt, vfwcvt and
vfncvt form and the two bfloat16 conversions, the second one only when
neither format is binary64. A conversion
passes five stages: unpack, normalize, align (denormalizing a tiny float
result), round and pack. Tininess is detected after rounding. The rtz forms
round toward zero whatever frm holds, and vfncvt.rod.f.f.w rounds to odd
from binary64 and from binary32. Integer results that do not fit saturate
with NV and without NX.

.. list-table::
   :header-rows: 1

   * - Source
     - Signed result
     - Unsigned result
   * - NaN
     - largest positive
     - all ones
   * - +inf or too large
     - largest positive
     - all ones
   * - -inf or too negative
     - most negative
     - 0

The source and destination formats are 8-, 16-, 32- and 64-bit integers,
binary16, bfloat16, binary32 and binary64, named by the format codes of
``kdy_fpu.vh``. The source element sits in the low bits of
``cvt_src_i``, and the bits above it are ignored. The result sits in the
low bits of ``cvt_res_o`` with zeros above it. bfloat16 is unpacked and
rounded as a binary32 with a shorter fraction, so bfloat16 to binary32 is
exact and binary32 to bfloat16 rounds by frm. A NaN result is the
canonical NaN of its format (0x7e00 for binary16, 0x7fc0 for bfloat16),
and a signaling NaN source raises NV.

A converter built with ``WIDE`` set to 0 never takes a 64-bit element. It
reads the 64-bit format code as the 32-bit one and keeps a 32-bit
significand, which takes about half the cell area of a full one.

Divide and square root
~~~~~~~~~~~~~~~~~~~~~~

vfdiv, vfrdiv and vfsqrt use the shared divider (``kdy_fpu_div``) through
``kdy_fpu_dseq``, which passes binary16 elements with the divider's
binary16 select. A divide micro-op enters the operand stage only when the
lanes are empty. The sequencer then sends its active elements to the
divider one at a time, skipping inactive ones, and hands the EG to the
write stage. No other micro-op and no reduction step enters until it has.

Flags and completion
~~~~~~~~~~~~~~~~~~~~

The flags of each active element are ORed over the instruction, and the
last write raises ``fpu_done`` with them on ``fpu_done_fflags``. Flags of
masked-off, tail and prestart elements are dropped.

Reduction port
~~~~~~~~~~~~~~

The permute pipe borrows the FP lanes for FP reductions. A request takes
the operand stage in a cycle without a micro-op and is answered six cycles
later, in request order, with lane 0's result. ``prm_fpu_req_dbl`` selects
binary64 and ``prm_fpu_req_half`` binary16, and binary32 is used when both
are low. Narrower operands and results use the low bits, and the result
bits above its width are zero.

.. list-table::
   :header-rows: 1

   * - ``prm_fpu_req_op``
     - Operation
     - Result with ``prm_fpu_req_half`` high
   * - 0
     - a + b on the FMA
     - binary16 in bits 15 to 0
   * - 1, 2
     - minimum or maximum of a and b, as vfmin and vfmax
     - binary16 in bits 15 to 0
   * - 3
     - a widened by one format (binary32 to binary64, or binary16 to
       binary32 with ``prm_fpu_req_half`` high), as vfwcvt.f.f.v
     - binary32 in bits 31 to 0

``fpu_prm_req_ready`` is low while the pipe holds or a divide is in flight.
``fpu_age_id`` is the instruction in the execute slot, and its micro-ops
issue only while ``fpu_age_ok`` is high, so FP work waits only for older
reductions.

Measured figures
~~~~~~~~~~~~~~~~

``make synth-unit UNIT=kdy_fpu UNIT_FILES=rtl/fpu/fpu_unit.f
UNIT_SDC=syn/kdy_unit.sdc UNIT_AREA=12000`` synthesizes the pipe alone at
the slow corner. With binary16 and bfloat16, the narrow second converter
of each lane and the four-entry old-destination queue, it reports a cell
area of about 10,680 um2 against the architecture's FP budget of
12,000 um2, up from about 10,070 um2 in release 1.0. Every path meets
400 MHz on the netlist, with a worst slack of +80.3 ps in the second
converter's output stage. The FMA's binary16 round stage (``half_q[4]`` of
``kdy_fpu_fma`` to ``rd_res_q``) moved between -34 ps and +84 ps when only
the operand fetch was edited, so that stage has less margin than the
figure suggests. In release 1.0, ``make synth`` also met 400 MHz on every
path of the pipe, with at least 212 ps in the FMA add stage and 245 ps in
its normalize stage.

FP fused multiply-add
---------------------

``kdy_fpu_fma`` is the fused multiply-add of one FP lane, and the FP pipe has
one per 64-bit lane. Each cycle it takes one binary64 operation, two
binary32 operations or two binary16 operations, one in each 32-bit half of
every operand, and it returns the results exactly five cycles later. It is
fully pipelined, so the two instances sustain one EG per cycle, or half an
EG at SEW 16.

Inside, a low lane (``u_low``, 53-bit significands) runs the binary64
operation or the low binary32 or binary16 one, and a high lane (``u_high``,
24-bit significands) runs the high one. The lanes share one 53x53
multiplier array (``u_mul``). Only the multiplier is shared. Alignment,
addition, normalization and rounding are built once per lane.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - clock and active-low asynchronous reset of the valid bits
   * - ``fma_valid_i``
     - in
     - an operation is presented
   * - ``fma_hold_i``
     - in
     - freezes every stage, including the outputs
   * - ``fma_dbl_i``
     - in
     - 1 for one binary64 operation, 0 for two binary32 or binary16
       operations
   * - ``fma_half_i``
     - in
     - 1 for two binary16 operations, each in bits 15:0 of its 32-bit half
       (bits 31:16 ignored), when ``fma_dbl_i`` is 0
   * - ``fma_rm_i`` (3)
     - in
     - rounding mode: 0 RNE, 1 RTZ, 2 RDN, 3 RUP, 4 RMM
   * - ``fma_mode_i`` (2)
     - in
     - operation, see below
   * - ``fma_a_i``, ``fma_b_i``, ``fma_c_i`` (64 each)
     - in
     - operands
   * - ``fma_valid_o``
     - out
     - a result is presented
   * - ``fma_res_o`` (64)
     - out
     - the binary64 result, the two binary32 results in place, or the two
       binary16 results in bits 15:0 of each half with bits 31:16 zero
   * - ``fma_flags_o`` (10)
     - out
     - exception flags {NV, DZ, OF, UF, NX} of the binary64 or low result
       in bits 4:0, and of the high result in bits 9:5

.. list-table:: Operation modes (``KDY_FMA_*`` in ``kdy_uop.vh``)
   :header-rows: 1

   * - Code
     - Name
     - Result
     - Operand ignored
   * - 0
     - ``KDY_FMA_MADD``
     - a*b+c, rounded once
     - none
   * - 1
     - ``KDY_FMA_MUL``
     - a*b
     - c
   * - 2
     - ``KDY_FMA_ADD``
     - a+c
     - b

The FMA never negates an operand. You apply the sign changes of vfsub,
vfrsub, vfnmacc, vfmsac and the other negated forms to the operand signs
before the FMA, and you convert binary32 operands to binary64 for the
widening forms. An ignored operand raises no flag, even when it is a
signaling NaN.

Handshake
~~~~~~~~~

An operation is taken in a cycle where ``fma_valid_i`` is high and
``fma_hold_i`` is low. Its result is presented with ``fma_valid_o`` five
unheld cycles later, and it is consumed in a cycle where ``fma_hold_i`` is
low. While ``fma_hold_i`` is high, no stage moves, ``fma_valid_i`` is
ignored and the outputs keep their values. Only the valid and format bits
are reset. The data registers load only with a valid operation, so the high
lane stays still during binary64 work.

Stages
~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Registers
     - Work
   * - 1, unpack
     - ``up_*``
     - Binary64 and the binary32 fields are unpacked in parallel and the
       format selects the result. Subnormal significands of a and b are
       normalized with a leading-zero count, so every nonzero product has
       its top or next bit set. The addend is left as it is. The alignment
       shift of the addend is formed from the exponents and the counts, and
       the stage decides whether it is clamped at the top of the accumulator
       or below its bottom. Because the counts settle after the exponent
       sums, each clamp compares only seven bits of the exponent gap with
       their sum. The clamps are registered as two bits and applied in the
       next stage, so no select waits for them here. Special
       operands (zero, infinity, quiet and signaling NaN) are classified,
       and the NaN, invalid and infinite outcomes are decided here. The
       substitute operand of modes 1 and 2 is applied after the unpack.
   * - 2, multiply and align
     - ``ml_*``
     - The multiplier forms 53 partial-product rows and reduces them with
       3:2 compressors to a sum row and a carry row. In parallel the addend
       is shifted right into the accumulator by the clamped shift and
       complemented for an effective subtraction, and the bits shifted out
       below it are collected as sticky. One more 3:2 level merges the
       addend with the product rows. The biased exponent of the accumulator
       top is taken from the addend, or from the product less the
       leading-zero counts, with the bias of the format.
   * - 3, add
     - ``ad_*``
     - Two prefix trees over the whole accumulator give, for every bit, the
       carry group of the bits below it and the group from it to the top.
       From these each bit takes its own value of the sum, the sum plus one
       or the inverted sum, so no carry out has to reach every bit. The stage
       keeps the magnitude and the sign of the result, and computes the
       largest left shift that keeps the exponent at or above the smallest
       normal.
   * - 4, normalize
     - ``nm_*``
     - A leading-zero count, stopped at the subnormal boundary, drives the
       left shift. A result below the subnormal range is shifted right
       instead. The stage keeps the rounding field with guard and round
       bits and the sticky bit. Sticky does not wait for the shifters. An OR
       scan from the top marks the bits more than a field below the leading
       one, and the right shift amount marks the bits it drops.
   * - 5, round
     - ``rd_*``
     - The packed result is incremented beside the rounding decision, which
       then only selects, with the carry into the exponent. Overflow goes to
       infinity or the largest finite number, underflow is flagged, and the
       special, zero or rounded result is chosen. A binary16 result takes its
       guard and round bits from inside the binary32 field. The result and
       flags leave from these registers.

The accumulator of a lane is 3p+2 bits wide (161 bits in the low lane, 74 in
the high lane, for p the significand width). The product sits in the low 2p
bits and the addend starts at the top and shifts right. An addend larger
than the product by more than the accumulator stops at the top, which leaves
the product at least two bits below it, where it counts only as sticky.

In binary32 mode, the low lane carries its significand in the top 24 bits
of its 53-bit field. The multiplier then takes the low significand in bits
23:0 and the high one in bits 52:29 of each operand. Each partial-product row
keeps only the half of the multiplicand that matches its multiplier bit, so
the cross products vanish, and the two products land in bits 47:0 and
105:58 with nothing carried between them.

The addend needs no normalization. A subnormal addend that is shifted
right loses only bits far below the rounding position of the result, and
one that stops at the top still leaves the product below its last bit.

An effective subtraction is computed with the addend complemented, so the
merged rows sum to P-C-1, and P-C is that sum plus one (modulo the
accumulator width). If P-C carries out of the accumulator, the product is at
least the addend and P-C is the magnitude. Otherwise the inverted P-C-1 is
C-P. When addend bits were shifted out below the accumulator, the true
difference lies between P-C-1 and P-C, so P-C-1 is kept and the sticky bit
stays set.

The prefix trees (``kdy_fpu_fma_prefix``) are Brent-Kung trees, one scanning
up from bit 0 and one down from the top bit. The incrementer of the round
stage (``kdy_fpu_fma_add``) and the sticky scan of the normalize stage use
the same module.

Binary16
~~~~~~~~

A binary16 operation runs in the binary32 datapath of its lane. The unpack
moves the operand into the binary32 fields. Its exponent gains 112 without
an adder, because for exponents 1 to 30 the top exponent bit is copied
down through three inverted bits, and a subnormal significand is
normalized by the binary32 leading-zero count. The product of two 11-bit
significands and the sum with the addend are then exact, and the lane
rounds once. The bias of 15 is applied to the exponent of the accumulator
top, so the normalize stage stops at the binary16 subnormal boundary
(exponent -14) and the round stage sees overflow above exponent 15. The
round stage takes the 11-bit significand from the top of the binary32
field and the guard and round bits from the two bits below it, and ORs the
rest of the field into sticky. No binary32 result is formed and rounded
again, so double rounding cannot occur.

``fma_dbl_i`` takes priority over ``fma_half_i``. The upper 16 bits of each
operand half are ignored, and each result half carries zeros there.

Numerics
~~~~~~~~

Results follow IEEE 754-2008 with one rounding for a*b+c, for every
rounding mode of ``fma_rm_i``. Codes 5 to 7 round as RNE. Subnormal inputs
and outputs are handled in hardware, without flushing to zero. The rules
that go beyond the standard's defaults are these:

* Every NaN result is the canonical NaN (binary16 ``0x7e00``, binary32
  ``0x7fc00000``, binary64 ``0x7ff8000000000000``). Payloads are not
  propagated.
* NV is raised for a signaling NaN in any operand that is used, for
  infinity times zero (even when c is a quiet NaN), and for the sum of
  infinities of opposite sign when a and b are not NaN.
* Tininess is detected after rounding, so UF is raised when the result
  rounded to the full precision with an unbounded exponent would lie below
  the smallest normal, and the result is inexact.
* OF is always raised together with NX. DZ is never raised.
* An exact zero sum is +0, or -0 in RDN, unless both addends are zeros of
  the same sign. A product of mode 1 keeps its own sign when it is zero.

Timing and area
~~~~~~~~~~~~~~~

``make synth-unit`` synthesizes the FMA alone (``UNIT=kdy_fpu_fma``, the
default) at the ASAP7 slow corner against ``syn/kdy_fpu_fma.sdc``, which
gives the inputs 30% and the outputs 40% of the 2500 ps period.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - cell area of one FMA
     - the whole FP pipe, with two FMAs, under 12,000 µm²
     - 2,423.7 µm² (19,682 cells), so 4,847.4 µm² for the two
   * - worst setup slack at 400 MHz, layout estimate
     - 0 ps or more
     - +15.9 ps, from ``fma_dbl_i`` to ``up_gone_q``
   * - worst setup slack at 400 MHz, netlist as written
     - 0 ps or more
     - +156.0 ps, from ``fma_half_i`` to ``up_at_top_q``
   * - worst setup slack of the add stage, netlist as written
     - 0 ps or more
     - +177.3 ps, ``ml_carry_q`` to ``ad_mag_q``

The binary16 path costs 50.0 µm² in each FMA, or 100.0 µm² for the two,
over the 2,373.7 µm² of release 1.0. The unpack stage only registers its
clamp decisions, and the multiply stage applies them with the exponent
select, so the unpack stage meets the 30% input budget of this constraint
file.

Every register-to-register path of the FMA meets on the netlist as written.
Synthesis aims at 92% of the period (``syn/README.rst``) and trades area for
delay until its estimate just meets that aim, so the netlist figure of each
stage can move by tens of ps between netlists as the RTL changes.

Arithmetic units
----------------

The integer multiplier (``kdy_mul``), the integer divider (``kdy_div``) and
the FP divide and square root unit (``kdy_fpu_div``) are modules that the
integer and FP pipes instantiate. Each one expects its request inputs
straight from pipe registers: ``syn/kdy_unit.sdc`` allows 10% of the cycle
in front of a unit and 20% behind it. You can synthesize one unit alone with
``make synth-unit``, for example ``make synth-unit UNIT=kdy_div
UNIT_FILES="rtl/arith/arith.f rtl/div/div.f" UNIT_SDC=syn/kdy_unit.sdc``.
The figures below come from
that target at the ASAP7 slow corner.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cell area
     - Worst setup slack (netlist)
     - Worst setup slack (layout estimate)
   * - ``kdy_mul`` (two lanes)
     - 3,973 µm²
     - +178 ps
     - +11 ps
   * - ``kdy_div``
     - 610 µm²
     - +138 ps
     - +27 ps
   * - ``kdy_fpu_div``
     - 556 µm²
     - +253 ps
     - +70 ps

The multiplier's worst path alone is its final add (``acc_q``) and the
divider's is its result negation (``result_q``).

The divide units share ``kdy_arith_add``, a prefix adder, for their wide
subtractions. It is ``kdy_arith_seg_add`` with no field boundary, which the
multiplier uses for its final add.

Multiplier
~~~~~~~~~~

Each 64-bit lane holds sixteen unsigned 16x16 partial products, and every
SEW reuses them. A lane places the product of every element in a field of
twice the element width, so a lane has one 128-bit field at SEW 64, two at
SEW 32, four at SEW 16 and eight at SEW 8. At SEW 8 the eight byte products
use eight of the sixteen partial products, two of them with both operands
shifted up by eight bits so that their products land in the upper fields.
The multiplier takes a new EG every cycle and returns it ``KDY_MUL_LAT``
(4) cycles later.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Operand select per operation and SEW, partial product bits, Dadda
       compression of all sixteen products to two rows. The rows of one
       field never carry into the next, because every bit is non-negative
       and a field holds the whole unsigned product.
   * - 2
     - Signed corrections (subtract ``y << SEW`` for a negative ``x`` and
       ``x << SEW`` for a negative ``y``), the addend, the vsmul rounding
       half, then a carry-save tree to two rows that kills carries at field
       boundaries.
   * - 3
     - One 128-bit prefix add of the two rows (``kdy_arith_seg_add``). Its
       propagate terms are cleared at the field boundaries of the SEW, so
       no carry passes into the next field.
   * - 4
     - Result select per element: low half, high half, whole field
       (widening) or the vsmul result with its round fix and saturation.

``mul_hold_i`` freezes every stage, the output included, and
``mul_valid_i`` is ignored while it is high. The negated forms (vnmsac,
vnmsub) add the inverted addend and invert the low half, which gives
``c - a*b`` without a second adder. vsmul adds half an LSB for rnu and rne,
clears the result LSB on an rne tie, and ORs the sticky bits into it for
rod. Only ``-2^(SEW-1)`` squared overflows, and it saturates to
``2^(SEW-1)-1`` with the bytes of that element set in ``mul_sat_o``.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``mul_valid_i``, ``mul_hold_i``
     - a request, and a freeze of every stage
   * - ``mul_op_i`` (4)
     - ``KDY_MUL_*`` in ``kdy_uop.vh``
   * - ``mul_sew_i`` (2), ``mul_vxrm_i`` (2)
     - source SEW, and the fixed-point rounding mode for vsmul
   * - ``mul_half_i``
     - for the widening forms, the 64-bit half of the source EGs that feeds
       this destination EG
   * - ``mul_a_i``, ``mul_b_i``, ``mul_c_i`` (128 each)
     - vs2, vs1 or the replicated scalar, and the old vd
   * - ``mul_valid_o``, ``mul_data_o`` (128)
     - the destination EG
   * - ``mul_sat_o`` (16)
     - per destination byte, vsmul saturated

vmadd and vnmsub multiply vs1 by vd and add vs2, as in the RVV 1.0
specification. The widening multiply-adds take the double-width vd EG as
``mul_c_i``. vwmaccsu multiplies signed vs1 by unsigned vs2, and vwmaccus
unsigned ``rs1`` by signed vs2.

Divider
~~~~~~~

``kdy_div`` takes one EG and divides its active elements one at a time,
lowest element first, with a restoring radix-4 recurrence. Each step
compares the partial remainder with one, two and three times the divisor in
parallel and keeps two quotient bits. An element is loaded (the divisor
magnitude, and the dividend at the top of the quotient register), its triple
divisor is formed while a negative dividend is negated in place, and SEW/2
steps follow, so an element takes SEW/2 + 2 cycles. The negation of the
top-aligned dividend equals its aligned magnitude, because the bits below
the element are zero. The sign fix and the write into the result EG of one
element overlap the load of the next.

.. list-table::
   :header-rows: 1

   * - SEW
     - Cycles per element
     - Accept to ``div_valid_o``, every element active
   * - 8
     - 6
     - 98
   * - 16
     - 10
     - 82
   * - 32
     - 18
     - 74
   * - 64
     - 34
     - 70

In general ``div_valid_o`` rises ``n * (SEW/2 + 2) + 2`` cycles after the
accepting cycle for ``n`` active elements, and one cycle after it when no
element is active. ``div_ready_o`` is high only when the unit is empty, and
a result waits in ``div_data_o`` until ``div_ready_i``. An element is active
when the ``div_active_i`` bit of its lowest byte is set. Inactive elements
return zero bytes.

.. list-table::
   :header-rows: 1

   * - Case
     - Quotient
     - Remainder
   * - divisor 0
     - all ones
     - the dividend
   * - signed, dividend ``-2^(SEW-1)``, divisor -1
     - the dividend
     - 0

FP divide and square root
~~~~~~~~~~~~~~~~~~~~~~~~~

``kdy_fpu_div`` computes one binary16, binary32 or binary64 quotient or
square root at a time with a radix-2 restoring recurrence. Division and
square root share one 58-bit subtractor, and each cycle gives one result
bit. Operands are unpacked and subnormals normalized in the first cycle. The
second cycle scales the first remainder so that the quotient starts with a
one, or makes the radicand exponent even. After the steps, a tiny result is
shifted to the subnormal range, the rounding increment is decided, and the
result is packed. The unit holds a binary16 or binary32 operand in the
binary64 field positions, so every format uses the same datapath.
``fdiv_half_i`` selects binary16 when ``fdiv_dbl_i`` is low, and the
operands are then read from bits 15 to 0. The recurrence stops after the
significand and one round bit of the format, and the result is rounded once
at the precision and exponent range of the format.

.. list-table::
   :header-rows: 1

   * - Format
     - Result bits
     - Accept to ``fdiv_valid_o``
   * - binary16
     - 12
     - 18 cycles
   * - binary32
     - 25
     - 31 cycles
   * - binary64
     - 54
     - 60 cycles
   * - NaN, infinity or zero operand, division by zero
     - none
     - 2 cycles

Every RISC-V rounding mode (``fdiv_rm_i`` 0 to 4) is handled, and subnormal
inputs and outputs are handled in hardware. A NaN result is the canonical
NaN (``0x7e00``, ``0x7fc00000``, ``0x7ff8000000000000``), and a binary16 or
binary32 result has the bits above its width zero. ``fdiv_flags_o`` is
``{NV, DZ, OF, UF, NX}``. UF follows tininess after rounding. For division
and square root this equals tininess before rounding, because a quotient of
two p-bit significands is never less than one ulp below a power of two
unless it is exact, and a square root is never tiny.

.. list-table::
   :header-rows: 1

   * - Operation
     - Operands
     - Result
     - Flags
   * - divide
     - either operand NaN
     - canonical NaN
     - NV if either is signaling
   * - divide
     - 0/0 or infinity/infinity
     - canonical NaN
     - NV
   * - divide
     - finite non-zero / 0
     - signed infinity
     - DZ
   * - divide
     - infinity / finite
     - signed infinity
     - none
   * - divide
     - 0 / finite non-zero, or finite / infinity
     - signed zero
     - none
   * - square root
     - NaN
     - canonical NaN
     - NV if signaling
   * - square root
     - negative non-zero, including -infinity
     - canonical NaN
     - NV
   * - square root
     - -0, +0 or +infinity
     - the operand
     - none

Permute pipe
------------

``kdy_prm`` executes the reductions, permutes, mask instructions and scalar
moves. It holds a two-entry pipe queue, three operand fetch paths of the
integer pipe's kind (``kdy_alu_fetch``), one execute stage that works on one
instruction at a time, and a write register. The fetch paths read ahead into
the next queued instruction while the execute stage finishes the current one,
so a new instruction starts with its first source EGs already queued.

Each instruction is decoded once, at issue, by ``kdy_prm_dec`` into a kind,
the element bounds of its body, the EG range of each source walk, and for
slides the EG offset and byte shift. The execute stage copies these controls
into its own registers when it enters the queue slot, which costs one cycle
per instruction. Because a slot stays valid until its last write retires it,
the stage marks each slot it enters (``x_taken_q``) and enters it again only
after the queue has freed it.

``kdy_prm`` connects the queue, the execute stage and the write register to
the pipe's ports. ``kdy_prm_exec`` holds the execute stage's instruction
controls, the element bounds and the v0 check, and instantiates the step
control and the datapaths below it:

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``kdy_prm_dec``
     - issue decode into the kind, the body bounds and the source walks
   * - ``kdy_prm_opq``
     - the pipe queue and the three operand fetch paths
   * - ``kdy_prm_exec``
     - the execute stage: instruction controls, element bounds, the v0
       check, and the step, element, mask and reduction modules
   * - ``kdy_prm_step``
     - the execute phase, the step control, the walk counters, the
       gather and vcompress assembly register, the slide window and the FP
       reduction requests
   * - ``kdy_prm_elem``
     - element masks, slide and index data, vcompress packing, and the
       gather request and element stages
   * - ``kdy_prm_red``
     - integer reduction mask register, prepare stage, accumulator and fold
   * - ``kdy_prm_simd``
     - element-wise combine of the integer reductions
   * - ``kdy_prm_mask``
     - mask logic, vmsbf/vmsif/vmsof, vcpop.m and vfirst.m for one EG
   * - ``kdy_prm_wb``
     - the write register, the write check and the done and progress
       reports

.. list-table::
   :header-rows: 1

   * - Fetch path
     - Source
     - Used by
   * - A (read 8, check 15)
     - vs2, read in EG order
     - every kind except gathers, ``vid`` and ``vmv.s.x``
   * - B (read 9, check 16)
     - vs1, read in EG order
     - gather indices, the vcompress mask, mask logic, the reduction scalar
   * - C (read 10, check 17)
     - old destination
     - mask logic and vmsbf/vmsif/vmsof

vrgather reads its data EGs by index through read port 8 and check port 15,
which the A fetch path gives up while a gather executes. Check port 18 covers
v0 for the EG or element in work, and check port 19 covers each write.

Rates. The execute stage moves at the following rates when its operands are
ready and the write port is granted. ``make test`` measures them in the
``permute_rate`` test.

.. list-table::
   :header-rows: 1

   * - Instructions
     - Rate
   * - vslideup, vslidedown, vslide1up, vslide1down, vfslide1up,
       vfslide1down, vmv<nr>r.v
     - one destination EG per cycle, plus one cycle at the start when the
       slide amount is not a multiple of the EG's element count
   * - vrgather.vv, .vx, .vi, vrgatherei16.vv
     - one destination element per cycle
   * - vcompress.vm
     - one source element per cycle, then one cycle per destination EG
       that is left to write
   * - integer reductions
     - one source EG per cycle, then one to four folding cycles and the
       write
   * - FP reductions
     - one active element per round trip through the FP lanes, two round
       trips for the widening forms
   * - mask logic, vmsbf/vmsif/vmsof, vcpop.m, vfirst.m
     - one mask EG per cycle
   * - viota.m, vid.v
     - one destination EG per cycle

Slides. A slide whose amount is a multiple of the element count per EG
copies one source EG into each destination EG. Any other amount keeps the
previous source EG in a window register and funnels the pair, so each
source EG is read once. vslidedown writes zero where the source index
reaches VLMAX, vslideup leaves the elements below the amount with their
byte enables low, and the slide1 forms insert the scalar at element 0 or
``vl-1``. The scalar of vfslide1up, vfslide1down or vfmv.s.f is checked
at issue. At SEW 16 it is used only when bits 63 to 16 are all ones, and at
SEW 32 only when bits 63 to 32 are, otherwise the canonical NaN of the
format (0x7e00 or 0x7fc00000) takes its place.

Gathers. A gather runs in three stages, one element per cycle. The index
stage takes one index from the B fetch path (or the scalar for .vx and .vi)
and registers the address of the source EG that holds the indexed element.
The request stage asks the scoreboard for that EG and requests it from the
register file, and the element arrives in the next cycle and is placed in an
assembly register, which is written once the destination EG is complete. An
index at or past VLMAX, or an inactive element, needs no read. A complete
destination EG moves to the write register in the cycle it arrives if that
register is free. Otherwise it waits in the assembly register, and no
element leaves the request stage until it has moved on. The request stage
therefore sends an element only when no EG is waiting and no complete EG is
arriving while the write register is occupied. This condition is formed
from registers only, so the write grant stays out of the read request. A
waiting EG keeps its own instruction ID, because the next instruction can
enter the execute stage meanwhile. That instruction writes nothing and
leaves the assembly register alone until the EG has moved on. The
register in front of the request keeps the index select and the VLMAX
compare out of the path through the scoreboard and the bank arbiter.

While a gather read waits on read port 8 and the B path holds an index EG,
the B path does not request the bank of that read. The round-robin bank
arbiter would otherwise grant the bank to the B path after a run of gather
reads there, which costs the gather a cycle. The hold is formed from
registers only, and the B path requests as usual once its queue is empty.

vcompress walks vs2 one element per cycle and packs the selected elements
into the assembly register. It writes every destination EG from 0 to the
last body EG, with byte enables on the packed elements only, so an all-zero
mask writes each of those EGs with every byte enable low.

Reductions. Integer reductions first load vs1[0] into element 0 of a
128-bit accumulator whose other elements hold the operation's identity.
Each vs2 EG then passes three stages. The mask stage registers the EG's
element-active mask (body bounds and v0) in the cycle in which v0 is
checked, one cycle ahead of the data, and for the first EG in the same
cycle as the vs1 load. The prepare stage pops the EG, replaces its inactive
elements by the identity (the widening sums pair-add adjacent elements into
double-width slots) and registers it. The accumulate stage combines it
with the accumulator element by element (``kdy_prm_simd``). The mask stage
holds one mask and advances only when the prepare stage takes it, so the
walk still moves one EG per cycle and the first write comes no later than
before. After the last EG the accumulator is folded in halves down to one
element and written to element 0 of vd. The accumulator's second operand is
always the prepare register, which takes the upper half of the next
accumulator value after the last EG and after each fold. This keeps the
fold select behind the adder rather than in front of it. The adder of
``kdy_prm_simd`` sums every byte for both carries in and takes each byte's
carry from a three-level prefix over the lower bytes of its element, so no
carry ripples across more than one byte. No stage holds more than one
64-bit add or compare. FP reductions walk the active
elements in element order and send one request per element to the FP
lanes (``prm_fpu_req_*``), starting from vs1[0], so the unordered sums use
exactly the order of the ordered ones. At SEW 16 the requests raise
``prm_fpu_req_half``, and vfwredusum and vfwredosum first widen each
element to binary32 (operation 3) and then add at binary32 with both format
bits low. The flags of every response are ORed into ``prm_done_fflags``. An
FP reduction waits for ``prm_age_ok`` before its first request.

Mask results. Mask logic and vmsbf/vmsif/vmsof read the old destination EG
once, merge the body bits (for vmsbf/vmsif/vmsof the active bits) and write
every byte that holds a body bit. The first set bit is carried across the
two EGs of an e8, LMUL 8 mask.

Scalar results. vcpop.m, vfirst.m, vmv.x.s and vfmv.f.s write no register.
They end with a write-register entry that carries no write and puts the
64-bit result on ``prm_done_scalar``. They read their source even when vl
is 0, so dispatch sends them to the pipe whatever the body. vfmv.f.s sets
every bit above a binary16 or binary32 element (NaN-boxing), and vmv.x.s
sign-extends its element.

Scoreboard. The pipe reports destination progress at every write but never
reports source progress, so every source stays unread until the
instruction is done. This covers the sources that gathers, slides and
reductions read out of order, at the cost of holding a younger writer of an
in-order source (mask logic, whole-register moves) until the instruction
ends.

Memory path
-----------

The address check (``kdy_adr``) takes one memory instruction at a time. It
waits for v0 through check ports 7 and 8 when the access is masked, reads
``vrf_v0``, and reports source progress for V0. It then checks one page per
cycle (micro-TLB lookup, walker on a miss, canonical address,
permissions) and emits the line requests of each page one per cycle:

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``adr_req_valid``, ``adr_req_store``
     - a line request for the load unit or the store unit
   * - ``ldu_req_ready``, ``stu_req_ready``
     - the target accepts it
   * - ``adr_req_id`` (4)
     - in-flight ID
   * - ``adr_req_line`` (34)
     - physical line address (bits 39 to 6)
   * - ``adr_req_be`` (64)
     - active bytes in the line
   * - ``adr_req_dst_off`` (11)
     - destination position of image byte 0, modulo 2048, so image byte
       ``x`` goes to position ``(dst_off + x) mod 2048``
   * - ``adr_req_pitch`` (3)
     - ``p - 1``, where ``p`` (1 to 8) is the element pitch of the
       destination layout in units of the data EEW, the same for every
       request of one instruction
   * - ``adr_req_rev``
     - the request lies in one aligned 16-byte beat, and its image is that
       beat with its EEW-sized chunks exchanged end for end (only with
       ``p`` = 1 and nf = 1)
   * - ``adr_req_last``
     - the last request of the instruction

Every memory instruction that reaches the address check sends at least one
request. An instruction with no active byte, or one that traps before its
first line, sends one request with every byte enable low and ``last`` set.
After a trap no further line of the instruction is sent. The translation
outcome (``adr_xlt_*``) is reported in the cycle the last request is
accepted, which is when the instruction has cleared translation.

Address check details:

* Each request covers one line, and lines without an active byte are not
  sent. A trap or trim after some lines were sent is followed by one
  request with every byte enable low and ``last`` set; an empty request
  carries line and ``dst_off`` 0.
* An element is checked for the canonical address (or the 2^40 limit),
  then the walker's page fault and access fault, then the permissions.
  Elements need not be aligned, and no walk checks alignment.
* The micro-TLB replaces entries in FIFO order and never caches a walker
  fault. A cached entry with A clear, or D clear for a store, faults
  without an update. M privilege with translation is checked as S.
* ``seq_adr_valid`` comes only while ``adr_idle`` is high, and
  ``dsp_sfence`` only while the unit is idle. ``adr_xlt_done`` depends
  combinationally on the target's request ready.
* Requests leave in ascending destination order. Within one instruction,
  every request with an active byte places all of its bytes above every
  byte of the requests accepted before it, where image byte ``x`` lies at
  ``(dst_off + x) mod 2048`` and line byte ``b`` of a reversed request is
  image byte ``b`` with its chunk index inverted within the beat, so the
  rule is the same for the linear, row and reversed layouts.

The address check is built from four modules. ``kdy_adr`` captures the
instruction, waits for v0 and holds the state that both walks share: the
page register, the micro-TLB with the permission check, the request
register and the recorded fault. ``kdy_adr_unit`` walks unit-stride
accesses, and ``kdy_adr_elem`` walks every other access (element mode,
below). ``kdy_adr_pf`` looks up and checks prefetch lines (prefetch
lookup, below). Only the walk of the current instruction's mode moves the shared
registers.

The page register holds bits 63 to 12 of the address under check. It is
loaded with the base address when the instruction is accepted. The
unit-stride walk steps it to the second page, and the element walk loads it
with each segment's page and steps it when the segment crosses a page. The
micro-TLB and the walker take their VPN straight from this register, so no
mode select sits in front of the lookup compare. The canonical-address and
2^40 checks and the permission check are made once, on the lookup.

Both walks hand their requests to the one request register, so the load
unit, the store unit and the query compare see ``adr_req_*`` from flops. A
walk loads the register when it is empty or accepted in that cycle.

Element mode. Strided, indexed and segment accesses (every addressing mode
with nf above 1) are walked by ``kdy_adr_elem`` one segment per cycle, in
five registered stages:

* The walk steps through segments 0 to vl - 1 and passes on the active
  ones (from vstart, v0 bit set when masked). A strided or unit-stride
  segment address is kept in an accumulator that adds the stride every
  segment, so a restart from vstart walks the skipped segments at one per
  cycle. An indexed address is the base plus the index element, taken from
  a two-EG queue that reads the index group in order through read port 4
  and check port 9, from the EG of vstart on. Index source progress is
  reported as each index EG is used up, and v0 progress when the walk ends.
* Two address stages add the base to the index, the low 32 bits in the
  first and the high 32 bits with the carry in the second. The strided
  accumulator keeps its carry into the high half pending in the same way,
  so no stage holds a 64-bit adder.
* The check looks up the page of the segment address in the micro-TLB,
  with the walker on a miss, and checks permissions in the order of the
  unit-stride path. When the segment crosses a page, it then
  checks the next page, so a crossing segment takes two cycles.
* The emit stage holds one request per segment and line, so a segment
  (nf x EEW contiguous bytes) is one request, or two when it crosses a
  line. The second piece follows in the next cycle. The held request moves
  to the shared request register when it leaves.

Each request places its bytes in the destination layout of the load and
store units. With a pitch ``p`` of 1 the layout is linear, and element
``i`` lies at ``i`` x EEW. With ``p`` above 1 the layout is row space:
segment ``i = r x E + k``, where ``E`` = 16 / EEW, starts at
``r`` x 128 + ``k`` x ``p`` x EEW, and its field ``f`` follows at ``f`` x
EEW. The walk keeps ``k`` x ``p`` x EEW in a column register that adds
``p`` x EEW per segment and restarts at every row, so no multiplier is
needed. The pitch is chosen once, when the instruction is accepted:

.. list-table::
   :header-rows: 1

   * - Access
     - Pitch ``p``
   * - unit-stride segment
     - nf
   * - strided, stride ``q`` x EEW with ``q`` from nf to 8 and at least 2
     - ``q``
   * - any other strided, and indexed
     - nf
   * - strided, nf = 1, stride -EEW
     - 1, with ``adr_req_rev`` set

The stride test takes bits 6 to 0 of the stride shifted right by the EEW,
and compares bits 63 to 7 with zero, so no divider is needed.

A checked segment joins the held request instead of taking the stage when
it lies in the held request's virtual line and has the same ``dst_off``.
Pitched and reversed segments must also lie in the held request's row (row
``j`` is segments ``j`` x E to ``(j + 1)`` x E - 1), so a reversed request
never spans two destination EGs. Linear segments merge across rows, which
keeps a stride of one element at one request per line. Segments with one
``dst_off`` never share a byte. A reversed access needs no beat compare,
because elements of two beats of one line differ in ``dst_off`` by 32 per
beat. The held request waits while a candidate looks up its page or walks,
and while the walk steps over inactive segments. It leaves when a candidate
does not join it or when the walk has ended, so every merge that the rule
allows is made, across masked gaps and index waits too.

The last request of the walk carries ``last``. A walk without an active
segment, or one that ends with a fault, closes with an empty request, after
the held request.

Misaligned elements. Neither walk checks alignment. Element mode needs
nothing more, because it already checks a segment that crosses a page on
both pages and splits a segment at a line, and a single misaligned element
is a segment of one field. Its page-B fault reports the first byte of the
second page. A stride of -EEW takes the reversed request only when the
base is a multiple of EEW, because the chunk exchange of a reversed beat
assumes elements on the EEW grid. Any other base walks it as an ordinary
strided access.

The unit-stride walk can meet one element that starts in the first page
and ends in the second (the straddler). At acceptance the walk finds it
from the room left in the first page (``iss_room`` modulo the element
size gives the straddler's bytes in the first page, ``iss_room`` shifted
by the EEW its index), and registers whether it exists. The generator still
counts it in page A, so page A is checked for every active element with a
byte there. Page B is also checked when the straddler is active, and its
current element is then the straddler. The first-page lines go out after
page A passes, but the last of them leaves without the straddler's bytes,
which the generator drops from its byte mask before the lines are counted.
Those bytes follow as a request of their own for the same line, only after
page B passes and before the first line of page B, so requests stay in
ascending destination order and no byte of the straddler is accessed
before both pages have passed. A fault on page B blocks that piece. The
tval of a page-B fault at the straddler is the first byte of page B, and
the fault element is the straddler in either case, so a fault-only-first
load trims vl there.

Prefetch lookup. The address check also checks the lines of the stride
prefetcher's queue. The micro-TLB gives them a second compare port with its
own tag compare and read-out, which keeps the page register's path into the
walk's compare free of any select. The queue head is taken
(``adr_pfq_take``) when EN is set, no flush or sfence.vma is pulsed, the
lookup stage is empty or moves on in that cycle, and the walk does not use
its lookup. The unit-stride walk uses it in the cycle after its start, a
page step or a micro-TLB fill, which one flop of ``kdy_adr`` records. The
element walk uses it in every cycle in which its check stage is in the
lookup state. The prefetch port only reads the micro-TLB, so a prefetch
never starts a walk, never fills an entry or moves the FIFO pointer, and
never faults. A line passes two registered stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Register
     - Work
   * - Lookup
     - ``look_*_q``
     - In the cycle of the take, look up VA bits 38 to 12. With translation
       the line is kept when VA bits 63 to 38 are equal, the head's ASID is
       the one the micro-TLB entries were filled under, the page hits and
       ``kdy_adr_perm``, the permission check of the demand path used as
       for a load, allows the training context to read it. Without
       translation the physical line is the virtual one, and it is kept
       when VA bits 63 to 40 are zero.
   * - Check
     - ``out_*_q``
     - Pass a kept line when PA bits 39 to SIZE equal the same bits of the
       region base, and hold it until the AXI master takes it.

The ASID is compared in the lookup cycle, because a translated instruction
with another ASID empties the micro-TLB and takes its own ASID at the next
edge. A flush (``dsp_pf_flush`` or ``dsp_sfence``) empties both stages in
the next cycle, and no head is taken in the flush cycle. The region must
not change without a flush: the first cycle that shows a new
``dsp_pf_size`` or ``dsp_pf_base`` must have ``dsp_pf_flush`` high, or have
had it high in the cycle before, so no line checked against the old region
is offered. The bound checker asserts this.

.. list-table::
   :header-rows: 1

   * - Prefetch signals of the address check
     - Meaning
   * - ``adr_pfq_take``
     - depends combinationally on ``pfu_pfq_valid``, ``dsp_pf_en``, the two
       flush pulses and ``axi_pf_ready``, and never on the head's address
       or context
   * - ``adr_pf_valid``, ``adr_pf_line`` (34), ``adr_pf_priv``
     - from the check stage's flops, held until ``axi_pf_ready``
   * - ``adr_pf_idle``
     - both stages are empty; ``adr_idle`` does not include them

Load and store units record their hazards when they accept a request, so a
request never waits for a younger one:

* a load request records the youngest valid store-table entry of its line
  and waits until that entry is freed (B received),
* a load request also records the youngest older load request of its line
  that has not returned its data, and waits for it. Within one instruction
  it does so only when the two share a byte (zero stride, repeated
  indices), which keeps two reads of one byte out of flight together,
* a store-table entry records the youngest load request of its line that
  has not returned its data, and its write waits for that request.

Each wait is a flag of the waiting entry. It clears in the first cycle in
which the recorded entry is invalid or carries another generation bit, and
is never set again. A compare of the recorded index and generation bit made
only at issue can match a later occupant of the entry and deadlock (the
ordering model found this with a one-entry store table).

Load unit. ``kdy_ldu`` holds the four-entry instruction queue and the
16-entry load request queue (LRQ). An LRQ entry lives from acceptance until
its data has been released by the AXI master. The unit turns each request
into AR bursts of at most four transfers within its line: full 16-byte beats
for runs of fully active beats, and narrow INCR bursts for partly active
beats, so no inactive byte is read. Each burst takes one
reorder-buffer slot and returns through ``axi_rd_*`` in issue order. The
unit rotates the returned bytes into place, assembles each destination EG
and writes it once, through check port 5, with byte enables on the returned
bytes.

The read side is a module of its own, ``kdy_ldu_burst``. It walks the LRQ
entries in order, splits each into bursts (``kdy_ldu_ar``), drives AR, keeps
the burst queue and places each returned transfer in the return window. The
instruction queue, the LRQ with its hazard records, the assembly and the
row image stay in ``kdy_ldu``, which reads the entry under split and the
entry of the returning transfer for it. The split also tells whether a burst
takes every remaining byte of its entry. It finds this from the beats and
bytes past the burst, beside the burst mask instead of behind it, which
keeps the end of an entry off the path through the mask.

The burst queue keeps one entry per reorder-buffer slot, which is why a
slot is not reused before the load unit has taken its last transfer.
Narrow bursts never leave their 16-byte beat. The unit issues one burst per
cycle. Between LRQ entries it leaves one idle cycle, except after an entry
of a strided, indexed or segment access whose bytes form exactly one
naturally aligned chunk no wider than EEW. Such an entry is one burst, and
the next entry follows it without a gap. Touching one element-sized block
is not enough: a misaligned piece of three bytes in one quad needs two
bursts, and an entry drained after its first would never finish. The chunk
test is made when the request is accepted, so that the burst split stays
out of the path that loads the next entry. It is a tree of set and repeated
flags over the enabled bytes and over their pair, quad and octet ORs, and a
level counts only when its one touched block is full. The element width
enables the levels up to EEW.

Narrow split. A partly active beat is read as naturally aligned chunks of
1, 2, 4 or 8 bytes, none wider than EEW, that cover exactly its active
bytes. At the lowest remaining byte the split takes the widest chunk that
fits there, and extends the burst with following chunks of the same size,
each the widest at its own position, up to four transfers within the beat.
The widths are found per position from the full aligned pairs, quads and
octets of the beat, and the end of the burst is an OR of fixed shifts of
the first byte's one-hot code, so no adder sits on the path. For an
aligned request every chunk is one element, which gives the bursts of the
releases before misaligned elements were accessed. Returned transfers are
placed by their address, so a chunk that carries the end of one element
and the start of the next needs no special case. The unit buffers up to two returned transfers,
so RREADY never waits for a register-file grant, and queues up to two EG
writes, so the write grant does not reach the assembly registers. The EG and
instruction ID of the head write are kept in registers of their own, loaded
at the push or the write that makes an entry the head, so check port 5 and
the write request start from a flop. A full LRQ accepts a request
in the cycle its head entry frees, and the request takes that entry. A
request with no enabled byte needs no entry and is accepted when the LRQ is
full.

Indexed loads use SEW as their element width. The instruction's pitch
(``adr_req_pitch``, taken from its requests) decides how returned bytes
reach the register file:

.. list-table::
   :header-rows: 1

   * - Instruction
     - Placement
     - Write order
   * - linear (pitch 1)
     - the two assembly EGs, as above
     - ascending EGs of the group
   * - row (pitch 2 to 8)
     - the row image, at bits 6 to 0 of the position; bits 10 to 7 give
       the row
     - EG ``r`` of field 0, 1 up to nf - 1, then row ``r + 1``

The row image (``kdy_ldu_row``) is a 128-byte register with one enable per
byte. A returned transfer merges into the one or two 16-byte slices that it
covers. When data of a later row arrives, or the last data of the
instruction is in, the row is written field by field, one EG per cycle, so
EG ``j`` of every field is written before EG ``j+1`` of any field. A row
with no data is written with every byte enable low. The load reports a row
as written once its last field is written, so a consumer of any field
chains.

The image always presents field 0, whose element ``k`` is the image element
at ``(k x p) << eew``. After each field is written the image moves down by
one element, which brings the next field into place. The select of each
output byte depends only on the pitch and the EEW of the instruction, so an
output byte chooses from at most 23 image bytes, and the decode is shared by
its eight bits. A field costs one AND-OR level of 23 inputs after the image
flops, and the move costs a four-way multiplexer per image bit. The pitch
and EEW are copied into registers at the start of each row, so the
instruction queue read stays off the select and move paths.

The image takes no transfer while it is being written out, so a row costs
its transfers plus nf cycles. A second 128-byte image, filled while the
first drains, would hide the nf cycles. It is left out. Its 1,152 flops
alone take 347 µm², which is 9 % of the load unit's 3,853 µm² (both from
``make synth-unit UNIT=kdy_ldu_row UNIT_FILES=rtl/ldu/ldu.f
UNIT_SDC=syn/kdy_unit.sdc UNIT_AREA=3000`` and the same for ``kdy_ldu``
with ``rtl/lsu/lsu.f``), in each of the eight units. Little is lost,
because the address check issues one segment per cycle, so a row of
16 / EEW segments takes 16 / EEW cycles to request and hides the write-out
whenever 2 x nf is at most 16 / EEW. That covers every EEW 8 segment load
and EEW 16 loads of up to four fields. Wider elements with three or more
fields run at about half the rate that a second image would give. The
top-level test ``row_rate`` (``make test``) measured, from the first to the
last EG write of each load, against the fixed 24-cycle memory:

.. list-table::
   :header-rows: 1

   * - Load
     - EG writes
     - Cycles
     - EG per cycle
   * - vlseg3e8, LMUL 2
     - 12
     - 56
     - 0.21
   * - vlseg2e8, LMUL 4
     - 16
     - 103
     - 0.16
   * - vlseg4e16, LMUL 2
     - 16
     - 31
     - 0.52
   * - vlseg4e32, LMUL 2
     - 16
     - 31
     - 0.52
   * - vlseg2e32, LMUL 4
     - 16
     - 37
     - 0.43
   * - vlseg8e64, LMUL 1
     - 16
     - 25
     - 0.64
   * - vlse32, stride 16, LMUL 4
     - 8
     - 49
     - 0.16

The address check's one segment per cycle holds the EEW 8 loads,
vlseg4e16 and vlseg2e32. The row write-out holds vlseg4e32 and vlseg8e64,
and the pitched strided load is held by its element-sized bursts, one per
element.

A reversed request (``adr_req_rev``, pitch 1) lies in one 16-byte beat.
Each of its returned transfers has its data and lanes exchanged end for end
in EEW-sized chunks (byte ``b`` takes byte ``b`` XOR 15, 14, 12 or 8 for EEW
8 to 64) before the rotation. Its lowest address holds its highest
position, so its transfers reach the assembly from the upper of its two
EGs down. Each of them therefore names the lower EG whenever the request
places any byte there, a flag found at acceptance, so that the lower EG is
not written before the rest of the request is in.

The youngest store-table and LRQ entries are found from the generation bits
(``kdy_lsu_gen_tail`` and ``kdy_lsu_youngest``, shared by both units), which
requires both tables to allocate in index order from entry 0 after reset.
Apart from repeated bytes, the load-after-load wait looks only at entries of
other instructions. ``ldu_done`` follows the last EG write by one cycle.
After a cut-short instruction the remaining body EGs are written with every
byte enable low.

Store unit. ``kdy_stu`` holds the four-entry instruction queue and the
16-entry store table, allocated in order at request acceptance and freed in
order on B. A gather stage takes one entry at a time, reads its data EGs
through read port 3 and check port 6, and builds the line's beats in a
64-byte line buffer. The emit stage then issues one AW burst over the beats
that carry an active byte, with strobes on exactly the active bytes. The
unit also holds the query port.

The instruction's pitch (``adr_req_pitch``) decides how an entry is
gathered:

.. list-table::
   :header-rows: 1

   * - Entry
     - EGs read
     - Line buffer
   * - linear (pitch 1)
     - the EGs of the register group that hold the entry's bytes, in
       ascending order
     - each returned EG is rotated by ``dst_off`` bits 3 to 0 into one or
       two beats
   * - row (pitch 2 to 8)
     - EG ``r`` of every field, from field nf - 1 down to field 0, where
       ``r`` is bits 10 to 7 of the position of the entry's first byte
     - the row image is built, then each 16-byte slice of it that the entry
       covers is rotated in as a linear EG would be, one slice per cycle

The row image (``kdy_stu_row``) is a 128-byte register. Each field EG is
spread with the field-0 pattern (element ``k`` at byte ``(k x p) << eew``)
while the fields already inserted move up by one element, so after field 0
field ``f`` element ``k`` sits at ``((k x p + f) << eew)``. The spread
depends only on p and the EEW, which are fixed for an instruction, so every
image byte selects from at most five field bytes and no field-indexed
crossbar is needed. Every entry rebuilds its row, even when the previous
entry lay in the same row. A row entry takes nf read grants, one cycle for
the last insert, and one cycle per slice (at most five).

A reversed request (``adr_req_rev``) lies in one 16-byte beat. Its entry is
gathered as a linear one in image order, and its W beat has its
EEW-sized chunks exchanged end for end on the way out. Strobes stay in
memory order. The first and last image bytes of every request are found
at acceptance and kept in the table, so the gather stage does not search
the byte enables. For a reversed request they are the mirrors of its last
and first bytes.

The store unit offers AW and W together, and its request ready is low
while the table is full. Segment stores and row entries read their fields
out of order and report no source progress, so their data group is
released by ``stu_done``. Each store-table entry and each LRQ entry also
keeps its line minus one (``ldu_lrq_prev``), so that a query crossing into
the next line is compared without an adder on the query address. Store
source progress is reported in the cycle after each read grant. A line's
last EG counts as unread, because the next line may read it again. The
query hit also counts a request with active bytes that is offered in the
query cycle, load or store, and ignores ``qry_store``.

AXI master. ``kdy_axi`` gives each AR burst a free reorder-buffer slot (its
AXI ID) and writes each R beat into row ``4 x slot + beat``. A burst takes
the lowest free slot of 0 to 14, and slot 15 only when the others are busy
and no prefetch is outstanding or being issued. The slot numbers are kept in
a 16-entry delivery queue in allocation order, and slots are released from
its head, one transfer per cycle. A second pointer into the same queue
frees each slot when the load unit takes the last transfer of its burst.
The buffer is a 64 x 128-bit 1R1W RAM behind ``kdy_ram_1r1w``. Writes pass
through with ID 0 and at most eight outstanding; each B pulses
``axi_b_done`` to the store unit. Error responses go to the bus-error output
through one holding register per channel.

Prefetch reads. A checked line from the address check waits in a one-entry
register (``kdy_axi_pf``), which takes a line only while it is empty, so a
line can be taken every second cycle. AR takes the held line only in a cycle
in which the load unit offers no burst, EN is set, no flush is pulsed, fewer
than 16 prefetches are outstanding, no burst holds slot 15 and the AR buffer
is empty. The line then enters the buffer's output register directly, so a
prefetch never waits behind the buffer's ready. The read has ID 15, ARUSER
1, ARLEN 0, ARSIZE 16 bytes and its ARADDR at the line start, with the
ARCACHE of a burst and the ARPROT that the load unit forms from the training
privilege. Every burst has ARUSER 0. A prefetch is outstanding from the cycle
it enters the AR buffer until its beat returns, and a 16-entry queue keeps
the line of each. Reads of one ID return in order, so an R beat on ID 15
while a prefetch is outstanding belongs to the oldest one. Its data is
dropped before the RAM, it pops the queue, and nothing reaches the load
unit. SLVERR and DECERR on it are reported with the line address and
``berr_pf_o`` set, through the read channel's holding register. A prefetch
takes no slot, so it never holds back the data of a later burst, and bursts
keep 15 slots while any prefetch is outstanding and all 16 otherwise.
``dsp_pf_flush`` empties the register, a line handed over in the flush cycle
included, and prefetches already in the AR buffer or on the bus complete.

.. list-table::
   :header-rows: 1

   * - Between load unit and AXI master
     - Meaning
   * - ``ldu_ar_valid``, ``axi_ar_ready``
     - one burst, accepted when a slot is free and the AR buffer has room.
       A slot stays busy until the load unit takes the last transfer of its
       burst, so at most 16 bursts are open between the two units
   * - ``ldu_ar_addr`` (40), ``ldu_ar_size`` (3), ``ldu_ar_len`` (2),
       ``ldu_ar_prot`` (3)
     - address, AXI size, transfers minus one, protection
   * - ``axi_rd_valid``, ``axi_rd_data`` (128), ``axi_rd_last``,
       ``ldu_rd_ready``
     - released transfers in issue order; ``last`` ends a burst

.. list-table::
   :header-rows: 1

   * - Prefetch signals of the AXI master
     - Meaning
   * - ``adr_pf_valid``, ``axi_pf_ready``
     - a checked prefetch line, taken when the one-entry register is empty.
       The ready is a register and is low during reset and in the first
       cycle after it
   * - ``adr_pf_line`` (34), ``adr_pf_priv``
     - physical line address (bits 39 to 6), and the training privilege is
       not U (ARPROT bit 0)
   * - ``dsp_pf_en``, ``dsp_pf_flush``
     - EN of ``kdypf``, and the one-cycle flush pulse of a ``kdypf`` write
       or sfence.vma
   * - ``berr_pf``
     - with a read report on the bus-error output, the report is of a
       prefetch read

.. list-table::
   :header-rows: 1

   * - Between store unit and AXI master
     - Meaning
   * - ``stu_aw_valid``, ``axi_aw_ready``, ``stu_aw_addr`` (40),
       ``stu_aw_len`` (2), ``stu_aw_prot`` (3)
     - one write burst of 16-byte beats
   * - ``stu_w_valid``, ``axi_w_ready``, ``stu_w_data`` (128),
       ``stu_w_strb`` (16), ``stu_w_last``
     - write data in burst order, which can be taken ahead of its AW
   * - ``axi_b_done``
     - the oldest outstanding write has its B

Each request channel (AR, AW and W) passes through a two-entry skid buffer
(``kdy_axi_skid``). The AXI valid and payload come straight from the
buffer's output register, and the ready towards the load or store unit is a
register of its own, so no AXI input reaches either unit. When AXI has not
taken the request in the output register, a newly accepted request waits in
the second entry and the ready falls in the next cycle. The output register
takes the waiting request in the cycle AXI takes its own, so both sides run
at one transfer per cycle and a request reaches AXI in the cycle after it is
accepted whenever AXI keeps up. Each ready is computed one cycle ahead, so
the AR ready also falls while no slot will be free for a burst (slot 15
counts only while no prefetch will be outstanding), and the AW ready while
eight writes will be outstanding. The AR buffer carries the slot as the AXI
ID. The buffers added 124 µm² to the AXI master, and the prefetch register,
the prefetch line queue, the delivery queue and the free-slot choice added
377 µm² more, so the master has 1,374 µm² of cells besides the two RAM
macros, up from 997 µm² (``make synth-unit UNIT=kdy_axi
UNIT_FILES="rtl/axi/axi.f rtl/ram/ram.f" UNIT_SDC=syn/kdy_unit.sdc
UNIT_AREA=3000``). That run maps the RAM to its macros as the whole design
does, so it ends on the check that a unit run has none.

Write data is taken from the store unit whenever the W buffer has room, even
before the AW of its burst has been accepted, so that W ready does not depend
on AW valid. The W output register takes a beat only when the AW of its
burst is in the AW output register or has already been taken, so W is never
shown on AXI ahead of its AW. A count of the AWs shown minus the W bursts
completed makes that test, and a last beat in the W output register no longer
counts its burst.

An error report goes out in the cycle after the error response, with the
burst's start address. When both channels wait, the one that did not
report last goes first, and the read after reset. The readies towards the load
and store units and RREADY and BREADY rise one cycle after reset ends. The reorder buffer never reads
and writes one RAM row in the same cycle, which the RAM leaves undefined.

Cross-unit views for hazards and the query port:

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``stu_stt_valid`` (16), ``stu_stt_gen`` (16), ``stu_stt_line``
       (16 x 34), ``stu_stt_empty``
     - store-table entries, each with a generation bit that flips on every
       allocation
   * - ``ldu_lrq_valid`` (16), ``ldu_lrq_gen`` (16), ``ldu_lrq_line``
       (16 x 34)
     - load requests that have not returned their data
   * - ``dsp_pend_ld``, ``dsp_pend_st``
     - a vector load or store has been accepted by the dispatch port (this
       cycle included) and has not cleared translation
   * - ``dsp_sfence``
     - sfence.vma executes; the micro-TLB is emptied

Stride prefetcher
~~~~~~~~~~~~~~~~~

The prefetcher (``kdy_pfu``) learns the stride of each static unit-stride
load and puts the lines that the same load will read D iterations later into
an 8-entry line queue. The address check takes the queue head in a cycle in
which its own walk leaves the micro-TLB lookup idle. The unit holds no read
data and has no path into the demand pipes. It listens to the issue bus,
the translation outcome and the context that the address check holds for
the load in translation, and every signal that it drives comes from its own
flops.

A load trains when it is a unit-stride, fault-only-first, whole-register,
mask or unit-stride segment load, EN is set, its translation clears without
a trap and vstart is below its effective vl (the trimmed vl after a
fault-only-first trim). The load flows through these stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Register
     - Work
   * - Capture
     - ``cap_*_q``
     - When the load enters translation (``seq_adr_valid``), keep bits 31 to
       29 and 25 to 7 of its word (the rest is fixed for an eligible load),
       the base, effective vl, vstart, EEW and field count.
   * - Event
     - ``evt_q``, ``sel_q``, ``line_ctx_q``
     - On ``adr_xlt_done``, compare the word with the four entries and
       register the event, the hit and a one-hot select of the entry: the
       hit entry, or on a miss the one that the round-robin pointer names.
       Take the training context (privilege, SUM, MXR, ASID and translation
       enable) from the address check, which still holds the load.
   * - Difference
     - ``dec_q``
     - Subtract the entry's last base from the load's base in two 32-bit
       halves. The high half is kept only as the flags "0", "1" and "all
       ones", and the borrow of the low half picks the one that makes the
       high word zero or all ones. The stride passes when its magnitude is 1
       to 32,767 bytes. The stage also sizes the footprint and writes the
       new base (and on a miss the word with confidence 0).
   * - Decision
     - table
     - Compare the stride with the stored one and update confidence and
       stride. A confident load records its footprint length and starts the
       target walk.
   * - Walk
     - ``walk_q``
     - Step through footprints 0 to D and the lines of each, one per cycle.
       Add the line offset to the low 32 bits of the training line, test
       the upper bits and push the line in the same cycle.
   * - Queue
     - 8 entries
     - Hold the line and the number of its context slot until the address
       check takes it.

Each of the four table entries holds a valid bit, the 22 word bits, the last
base (64 bits), the last stride (16 bits, signed), the confidence (none,
once, confident) and the length of the last footprint less one (8 bits). A
miss takes the entry that the allocation pointer names and advances the
pointer. The base is written in the cycle after the event and confidence and
stride one cycle later. The next translation outcome can come no earlier than
two cycles after the last one, because the next memory instruction issues
only after translation clears, and this is what keeps the table's writes
ahead of its next reads. The bound checker asserts the spacing.

The footprint is ``evl x fields << EEW`` bytes (the field count is 1 for
whole-register and mask loads, whose effective vl already counts the whole
registers or the mask bytes), 1 to 256 bytes from the base. The walk works on
byte offsets from the start of the training base's line, so footprint k
starts at ``base[5:0] + k x stride``, which fits 19 bits, and its lines are
those offsets shifted right by six. Footprints below the first one that is
wanted take one cycle each: all but D for a steady load, and footprint 0 for
the load that first makes the entry confident, which wants 1 to D. A line is
skipped when it lies in footprint k - 1. Lines of the training footprint are
skipped as well, but footprint k - 1 lies between footprint 0 and footprint
k and holds every line that the two share, so it needs no test of its own.
A confident entry
always holds a previous target, and that target is footprint D - 1 of the
current load, with the stored length, because the stride is the same and D
changes only with a ``kdypf`` write, which empties the table. The walk
therefore widens footprint D - 1 to the longer of the two lengths and needs
no stored target address.

The walk forms each line from a signed line offset of 13 bits. The low 32
bits of the line number come from one add, bits 39 and 38 take its carry or
borrow, and the upper bits are tested without an add: the training line's
bits 63 to 40 are tested for zero, one and all ones, and the carry or borrow
picks the result. The line that reaches the queue
keeps address bits 39 to 6 and a flag that its upper bits pass: canonical
for Sv39 with translation, and zero above bit 39 without. The queue head
shows bits 63 to 40 rebuilt from that flag, as a canonical or zero extension
when the flag is set and with bit 63 inverted when it is not, so the address
check drops the line exactly as it would drop the full address. A line
that arrives while all eight entries are taken is dropped, even when the
head leaves in the same cycle.

The training context is not stored per line. Two context slots hold it, and
a queue entry takes 36 bits: the 34 address bits, the flag and the slot
number. The walk pushes its lines on the current slot while that slot holds
the walk's context. When the context differs, the walk holds until the other
slot is free, then writes the context there and makes it current, which
costs the walk one cycle. The queue therefore holds at most two runs of
lines, the older one on the other slot, and that slot is free once the queue
is empty or its head is on the current slot. The head shows the context of its own slot. A wait only delays the
walk's lines, and it never happens when the queue is empty as the walk
starts.

A new training event ends the walk of the previous one. The walk may push a
line in the cycle of the event, from the entry select that it started with,
and pushes nothing in the next cycle, in which the select has moved. A flush
(``dsp_pf_flush``) empties the capture, event, decision and walk stages and
the queue in the next cycle, marks the current context slot stale, clears
the table's valid bits and returns the allocation pointer to entry 0, as
reset does.

Every stage holds at most one 32-bit add and its selects. The difference
stage has the one-hot select of the base, the two 32-bit subtracts side by
side and the zero tests. The walk has the select of the base, the 32-bit
add of the low half, the upper-bit test and the queue write, and the walk
step three 19-bit adds side by side. Unit synthesis (``make synth-unit
UNIT=kdy_pfu UNIT_FILES=rtl/pfu/pfu.f UNIT_SDC=syn/kdy_unit.sdc
UNIT_AREA=1200``) gives 627.4 µm² of cells and a worst setup slack of 165
ps at the slow corner (11 ps in the layout estimate). The table (452 bits)
and the line queue (288 bits) hold most of the flops.

Dispatch holds ``kdypf`` beside the vector CSRs in ``kdy_dsp_csr``. Its CSR
operand is 64 bits wide, a write is legalized before it is stored (the size
clamped to 12 to 40 and the base bits below the size cleared), and a read
returns the stored fields. Dispatch pulses ``dsp_pf_flush`` in the cycle a
CSR instruction that writes ``kdypf``, or sfence.vma, issues. An access to
``kdypf`` waits at the gate as a vector CSR access does and is never trapped
for privilege.

.. list-table::
   :header-rows: 1

   * - Prefetch control from dispatch
     - Meaning
   * - ``dsp_pf_en``
     - EN of ``kdypf``, to the prefetcher, address check and AXI master
   * - ``dsp_pf_dist`` (2)
     - D - 1, to the prefetcher
   * - ``dsp_pf_size`` (6), ``dsp_pf_base`` (28)
     - the legal region size (12 to 40) and base bits 39 to 12, to the
       address check
   * - ``dsp_pf_flush``
     - one-cycle pulse of a ``kdypf`` write or sfence.vma, to the
       prefetcher, address check and AXI master

.. list-table::
   :header-rows: 1

   * - Prefetcher inputs
     - Meaning
   * - ``seq_adr_valid``, ``dsp_iss_bus``
     - a memory instruction enters translation, with its issue fields
   * - ``adr_xlt_done``, ``adr_xlt_trap``, ``adr_xlt_trim``,
       ``adr_xlt_elem`` (8)
     - translation outcome; a trim ends the body at ``adr_xlt_elem``
   * - ``adr_xlt_priv`` (2), ``adr_xlt_sum``, ``adr_xlt_mxr``,
       ``adr_xlt_asid`` (16), ``adr_xlt_xlate``
     - context of the instruction in translation, read with
       ``adr_xlt_done``. The ASID is the micro-TLB's, which is the load's
       own whenever it translates

.. list-table::
   :header-rows: 1

   * - Between prefetcher and address check
     - Meaning
   * - ``pfu_pfq_valid``
     - the line queue holds a line
   * - ``pfu_pfq_va`` (58)
     - virtual address bits 63 to 6 of the head line
   * - ``pfu_pfq_priv`` (2), ``pfu_pfq_sum``, ``pfu_pfq_mxr``,
       ``pfu_pfq_asid`` (16), ``pfu_pfq_xlate``
     - training context of the head line
   * - ``adr_pfq_take``
     - the head leaves the queue in this cycle, checked or dropped; it is
       asserted only while ``pfu_pfq_valid`` is high
   * - ``pfu_idle``
     - no event, decision or walk stage is busy and the queue is empty; a
       trained table alone does not hold it low

Idle
----

``idle_o`` is the AND of the idle outputs of dispatch (queue and issue stage
empty), the sequencer (no response queued, no in-flight entry), the address
check, the load unit (no instruction, no LRQ entry), the store unit (no
instruction, empty store table), the AXI master (nothing outstanding, no
prefetch outstanding and no line in its prefetch register), the prefetcher
(``pfu_idle``) and the address check's prefetch lookup (``adr_pf_idle``).
