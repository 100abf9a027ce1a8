Keady-VPU interface specification
=================================

Keady-VPU is a RISC-V "V" 1.0 vector unit with VLEN 256, ELEN 64 and a
128-bit datapath, placed beside an RV64GC core. The core sends it vector
instructions in program order, and the unit answers each with one response,
also in program order. Memory is reached through one 128-bit AXI4 master,
and addresses are translated with the core's Sv39 page-table walker.
Besides RVV 1.0 with ELEN 64 and binary32 and binary64 FP, the unit
implements the Zvfh and Zvfbfmin extensions (binary16 vector FP and the
bfloat16 conversions), Zvbb (vector bit manipulation, which contains
Zvkb) and Zvkned (AES rounds and key schedule). A stride prefetcher asks
memory for the lines that a unit-stride load in a loop will read a few
iterations later.

This document is what you verify against. It gives every port, the vector
CSRs, the prefetch CSR, the response of every instruction, the illegal-instruction rules, the
ordering rules and reset. Where it is silent, the ratified RISC-V "V"
Standard Extension for Vector Operations, version 1.0, decides.

Ports
-----

All ports are synchronous to the rising edge of ``clk_i``. Valid and ready
pairs follow the AXI rule: a transfer happens in a cycle where both are
high, and a valid that is raised stays high with a stable payload until the
transfer.

.. list-table:: Clock, reset, dispatch and kill
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low, released synchronously to
       ``clk_i`` (see Reset)
   * - ``dsp_valid_i``
     - in
     - 1
     - an instruction is offered
   * - ``dsp_ready_o``
     - out
     - 1
     - the dispatch queue has room
   * - ``dsp_insn_i``
     - in
     - 32
     - the instruction
   * - ``dsp_rs1_i``
     - in
     - 64
     - x[rs1], or the 64-bit f[rs1] for the FP scalar operands (see
       Floating point)
   * - ``dsp_rs2_i``
     - in
     - 64
     - x[rs2]
   * - ``dsp_priv_i``
     - in
     - 2
     - effective privilege of data accesses (0 U, 1 S, 3 M)
   * - ``dsp_xlate_i``
     - in
     - 1
     - Sv39 translation applies to this instruction's accesses
   * - ``dsp_asid_i``
     - in
     - 16
     - satp.ASID
   * - ``dsp_sum_i``, ``dsp_mxr_i``
     - in
     - 1 each
     - mstatus.SUM and mstatus.MXR
   * - ``dsp_frm_i``
     - in
     - 3
     - fcsr.frm
   * - ``kill_i``
     - in
     - 1
     - one-cycle pulse: flush every queued instruction

.. list-table:: Response
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rsp_valid_o``, ``rsp_ready_i``
     - out, in
     - 1 each
     - one response per accepted instruction that is not flushed by kill
   * - ``rsp_kind_o``
     - out
     - 2
     - 0 done, 1 scalar result, 2 trap
   * - ``rsp_scalar_o``
     - out
     - 64
     - the scalar result (kind 1)
   * - ``rsp_fflags_o``
     - out
     - 5
     - FP exception flags to accumulate into fflags
   * - ``rsp_vxsat_o``
     - out
     - 1
     - the instruction saturated (the unit's vxsat is set as well)
   * - ``rsp_cause_o``
     - out
     - 5
     - exception cause (kind 2)
   * - ``rsp_tval_o``
     - out
     - 64
     - trap value (kind 2)
   * - ``rsp_vstart_o``
     - out
     - 8
     - vstart after the trap (kind 2)

.. list-table:: Walker
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``ptw_req_valid_o``, ``ptw_req_ready_i``
     - out, in
     - 1 each
     - a walk request; at most one is outstanding
   * - ``ptw_req_vpn_o``
     - out
     - 27
     - virtual page number (VA bits 38 to 12)
   * - ``ptw_rsp_valid_i``
     - in
     - 1
     - one-cycle walk result, at any cycle after the request was accepted
   * - ``ptw_rsp_ppn_i``
     - in
     - 28
     - physical page number of the leaf (PA bits 39 to 12); for 2 MB and 1 GB
       pages the low 9 or 18 bits are ignored
   * - ``ptw_rsp_size_i``
     - in
     - 2
     - 0 4 KB, 1 2 MB, 2 1 GB
   * - ``ptw_rsp_r_i``, ``_w_i``, ``_x_i``, ``_u_i``, ``_a_i``, ``_d_i``
     - in
     - 1 each
     - leaf PTE bits
   * - ``ptw_rsp_pf_i``
     - in
     - 1
     - the walk found no valid leaf (page fault)
   * - ``ptw_rsp_af_i``
     - in
     - 1
     - the walk took an access fault

The walker answers under the satp that the core holds. The core keeps satp
unchanged while a vector memory instruction that was dispatched before the
satp write has not had its response. The micro-TLB never keeps a walk that
ended in a page fault or an access fault, so after such a trap the page can
be mapped and the access retried without sfence.vma, and the retry walks
again.

.. list-table:: Memory query, idle and bus error
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``qry_valid_i``
     - in
     - 1
     - a scalar access asks whether it may go
   * - ``qry_addr_i``
     - in
     - 40
     - its physical address
   * - ``qry_size_i``
     - in
     - 2
     - log2 of its size in bytes
   * - ``qry_store_i``
     - in
     - 1
     - it is a store
   * - ``qry_hit_o``
     - out
     - 1
     - the answer, in the cycle after ``qry_valid_i``
   * - ``idle_o``
     - out
     - 1
     - nothing queued or in flight, no memory access outstanding and no
       prefetch pending (see Idle)
   * - ``berr_valid_o``
     - out
     - 1
     - one-cycle report of an SLVERR or DECERR response
   * - ``berr_addr_o``
     - out
     - 40
     - the address of the burst that got it
   * - ``berr_write_o``
     - out
     - 1
     - the response was a B (else an R beat)
   * - ``berr_pf_o``
     - out
     - 1
     - the R beat answered a prefetch read (0 for every demand read and
       every B)

.. list-table:: AXI4 master
   :header-rows: 1

   * - Ports
     - Meaning
   * - ``m_axi_awid_o`` (4), ``awaddr_o`` (40), ``awlen_o`` (8),
       ``awsize_o`` (3), ``awburst_o`` (2), ``awcache_o`` (4),
       ``awprot_o`` (3), ``awvalid_o``, ``awready_i``
     - write address; ID always 0, INCR bursts, size 16 bytes
   * - ``m_axi_wdata_o`` (128), ``wstrb_o`` (16), ``wlast_o``,
       ``wvalid_o``, ``wready_i``
     - write data
   * - ``m_axi_bid_i`` (4), ``bresp_i`` (2), ``bvalid_i``, ``bready_o``
     - write response
   * - ``m_axi_arid_o`` (4), ``araddr_o`` (40), ``arlen_o`` (8),
       ``arsize_o`` (3), ``arburst_o`` (2), ``arcache_o`` (4),
       ``arprot_o`` (3), ``aruser_o`` (1), ``arvalid_o``, ``arready_i``
     - read address; IDs 0 to 15, INCR bursts, ARUSER 1 on a prefetch
       read and 0 on every demand read
   * - ``m_axi_rid_i`` (4), ``rdata_i`` (128), ``rresp_i`` (2),
       ``rlast_i``, ``rvalid_i``, ``rready_o``
     - read data

Every AXI port name starts with ``m_axi_``. The unit offers W data of a
burst only together with or after its AW, and it never waits for W to be
accepted before offering AW. AxCACHE is 0011 (normal,
non-cacheable, bufferable) and AxPROT is ``{1'b0, 1'b1, priv != U}``
(data, non-secure, privileged), where ``priv`` is the data privilege of the
instruction that made the access. For a prefetch read it is the privilege
of the load that trained it.

Vector CSRs
-----------

The core sends every CSR instruction that names a vector CSR, and the unit
returns the old value as a scalar result. CSRRW, CSRRS and CSRRC take the
new value from ``dsp_rs1_i``, and the immediate forms take uimm5 from the
instruction's rs1 field. CSRRS and CSRRC with rs1 = x0, and CSRRSI and
CSRRCI with uimm5 = 0, do not write. CSRRW and CSRRWI always write, so they
are illegal on a read-only CSR even with rs1 = x0.

.. list-table::
   :header-rows: 1

   * - CSR
     - Number
     - Access
     - Content
   * - vstart
     - 0x008
     - read/write
     - bits 7 to 0; higher bits are ignored on write and read as zero
   * - vxsat
     - 0x009
     - read/write
     - bit 0
   * - vxrm
     - 0x00A
     - read/write
     - bits 1 to 0
   * - vcsr
     - 0x00F
     - read/write
     - vxrm in bits 2 to 1, vxsat in bit 0
   * - vl
     - 0xC20
     - read only
     - 0 to 256
   * - vtype
     - 0xC21
     - read only
     - vill in bit 63, vma bit 7, vta bit 6, vsew bits 5 to 3, vlmul bits
       2 to 0; 0x8000000000000000 while vill is set
   * - vlenb
     - 0xC22
     - read only
     - 32

A CSR access, and sfence.vma, waits at the head of the queue until every
older instruction has finished, so a CSR read sees the effect of every older
instruction. sfence.vma also waits until every older vector store has its B
response, and then empties the micro-TLB and flushes the prefetcher (see
Stride prefetcher). vstart is set to 0 by every vector
instruction that issues without a trap, vset included, and is not changed by
CSR accesses to other CSRs or by sfence.vma.

vset instructions
-----------------

vsetvli, vsetivli and vsetvl return the new vl as a scalar result. VLMAX is
LMUL x 256 / SEW. The new vl is:

* min(AVL, VLMAX), where AVL is x[rs1] (rs1 not x0) or uimm5 (vsetivli),
* VLMAX when rs1 = x0 and rd is not x0,
* min(old vl, VLMAX) when rs1 = x0 and rd = x0.

The new vtype is illegal, so vill = 1, vl = 0 and every other vtype bit 0,
when vsew is 4 to 7, vlmul is 100, LMUL is fractional and SEW > LMUL x 64
(mf8 allows e8, mf4 up to e16, mf2 up to e32), or any vtype bit from 8 to
63 is set (vsetvl takes vtype from x[rs2], vsetvli from zimm11). Any of these
still returns a scalar result (vl = 0).

Instructions
------------

The unit implements every vector instruction of RVV 1.0 with ELEN 64,
with binary32 and binary64 FP, and those of Zvfh, Zvfbfmin, Zvbb and
Zvkned. Every
other vector encoding raises an illegal-instruction trap.

.. list-table::
   :header-rows: 1

   * - Class
     - Instructions
   * - configuration
     - vsetvli, vsetivli, vsetvl
   * - CSR and system
     - CSRRW, CSRRS, CSRRC and their immediate forms on the vector CSRs
       and on ``kdypf``, sfence.vma
   * - integer and fixed point, .vv .vx .vi as RVV 1.0 defines
     - every single-width, widening and narrowing integer instruction,
       compares, the multiplier and divider, the saturating, averaging and
       scaling forms, vnclip and vnclipu
   * - floating point at SEW 16, 32 and 64
     - every FP arithmetic, multiply-add, divide, square root, compare,
       sign-injection, classify, min and max, merge and move instruction,
       vfrec7, vfrsqrt7 and every vfcvt, vfwcvt and vfncvt form
   * - bfloat16 (Zvfbfmin), SEW 16 only
     - vfwcvtbf16.f.f.v, vfncvtbf16.f.f.w
   * - bit manipulation (Zvbb)
     - vandn, vbrev.v, vbrev8.v, vrev8.v, vclz.v, vctz.v, vcpop.v, vrol,
       vror and vwsll (see Bit manipulation)
   * - AES (Zvkned), SEW 32 only, major opcode OP-VE
     - vaesef, vaesem, vaesdf and vaesdm (.vv and .vs), vaesz.vs,
       vaeskf1.vi, vaeskf2.vi (see AES rounds)
   * - reductions, permutes and masks
     - the integer and FP reductions, vrgather, vrgatherei16, vcompress,
       the slides, whole-register moves, mask logic, vcpop.m, vfirst.m,
       vmsbf.m, vmsif.m, vmsof.m, viota.m, vid.v and the scalar moves
   * - loads
     - vle8/16/32/64.v, vle8/16/32/64ff.v, vl1re*.v to vl8re*.v, vlm.v,
       vlse*.v, vluxei*.v, vloxei*.v, and the segment forms
       vlseg<nf>e*.v, vlseg<nf>e*ff.v, vlsseg<nf>e*.v, vluxseg<nf>ei*.v and
       vloxseg<nf>ei*.v with nf 2 to 8
   * - stores
     - vse8/16/32/64.v, vs1r.v to vs8r.v, vsm.v, vsse*.v, vsuxei*.v,
       vsoxei*.v, and the segment forms vsseg<nf>e*.v, vssseg<nf>e*.v,
       vsuxseg<nf>ei*.v and vsoxseg<nf>ei*.v with nf 2 to 8

Responses
---------

Every instruction that the unit accepts gets exactly one response, unless it
is flushed by kill before it issues. Responses are sent in program order. While ``rsp_valid_o`` is high and
``rsp_ready_i`` low, the kind and the fields that the kind uses stay
stable. The scalar and trap fields carry no meaning in a kind that does not
use them. ``rsp_fflags_o`` and ``rsp_vxsat_o`` are 0 on every response
except for the flags and saturation of the instruction itself, so the core
may OR them in on every response. A
response is sent as soon as the outcome of its instruction is final, which
can be long before the instruction has finished executing.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Response
     - Sent when
   * - vset
     - scalar: new vl
     - at issue
   * - CSR access (vector CSRs and ``kdypf``)
     - scalar: old value
     - at issue, after every older instruction has finished
   * - sfence.vma
     - done
     - at issue, after every older instruction has finished and every
       store has its B
   * - integer arithmetic, permutes and mask instructions without a
       scalar result
     - done
     - at issue
   * - vsadd, vsaddu, vssub, vssubu, vsmul, vnclip, vnclipu
     - done, with ``rsp_vxsat_o`` high when any active element of this
       instruction saturated
     - when execution ends
   * - floating-point arithmetic, conversions, compares, FP reductions,
       and vfmv.s.f, vfslide1up and vfslide1down
     - done, with ``rsp_fflags_o`` holding the flags that this instruction
       raised (0 for the moves and slides)
     - when execution ends
   * - vcpop.m, vfirst.m, vmv.x.s, vfmv.f.s
     - scalar: the result (vfirst.m -1 when no bit is set, vmv.x.s
       element 0 sign-extended, vfmv.f.s element 0, NaN-boxed at SEW 16
       and 32)
     - when execution ends, also at vl = 0
   * - load or store
     - done, or trap
     - when every active element has passed translation and the checks, or
       at the first faulting element
   * - fault-only-first load with a fault after element 0
     - done; vl is trimmed to the faulting element
     - when the elements before it have passed
   * - illegal instruction
     - trap, cause 2, tval = the instruction, vstart unchanged
     - at issue

The unit holds no fflags register. The core ORs ``rsp_fflags_o`` into its
own fflags. The vxsat CSR of the unit is set by every instruction whose
response has ``rsp_vxsat_o`` high, and stays set until software writes it.

After a trap response the unit issues nothing until ``kill_i``. The core
offers an instruction only in a cycle in which ``dsp_ready_o`` is high at
the start. Kill flushes every instruction still in the dispatch queue, and
these get no response. The core pulses kill only after it has taken the
trap. Instructions older than the trapping one are not affected and finish
normally.

Illegal instructions
--------------------

The following raise cause 2 with tval = the instruction before any state
changes (vstart, vl, vtype, registers and memory keep their values):

* an encoding that is reserved in RVV 1.0, or an instruction the unit does
  not implement yet (see the README's known issues),
* any instruction that depends on vtype while vill = 1 (everything except
  vset, CSR accesses and whole-register loads and stores),
* a register group that is not aligned to its EMUL, or an EMUL outside 1/8
  to 8 (memory EEW/SEW x LMUL, the index group of an indexed access, vzext
  and vsext SEW/f),
* a segment access whose fields take more than eight registers (nf x EMUL,
  each field counting at least one register) or run past v31,
* an indexed segment load whose destination fields overlap its index
  group,
* a destination group that overlaps a source group other than as RVV 1.0
  section 5.2 allows (a mask destination may overlap only the lowest
  register of a source group; vzext and vsext only the highest part of the
  destination group when the source EMUL is at least 1),
* a register read at two EEWs by one instruction (RVV 1.0 section 5.2).
  The sources are counted with their EEW: vs1, vs2 and vs3 groups, the
  destination group of the multiply-add forms (which is also read), and
  v0 at EEW 1 when vm = 0 or when v0 carries the carry or merge select.
  Examples are vwadd.wv or vnsrl.wv with vs1 inside the vs2 group,
  vadd.vv v1, v0, v2, v0.t, vwmacc.vv with vs1 or vs2 inside the
  destination group, an indexed store whose data and index groups share
  a register at different EEWs, and vcompress.vm or vrgatherei16.vv
  (at SEW other than 16) with vs1 inside the vs2 group. A register read
  twice at one EEW is legal, also at different positions of two groups,
  and so is v0 as both a mask operand and the mask. The vs1 of a widening
  reduction counts at 2 x SEW, every field of a segment store counts, and
  an undisturbed destination element does not make vd a source,
* a masked instruction (vm = 0) with vd = v0 whose destination is neither
  a mask nor the scalar result of a reduction, and vadc or vsbc with
  vd = v0,
* whole-register loads and stores with nf not 1, 2, 4 or 8, or vd not a
  multiple of nf, and whole-register stores with a width field other
  than 000,
* memory instructions with mew = 1,
* a write to vl, vtype or vlenb,
* floating-point instructions at SEW 8, except the six conversions
  vfwcvt.f.x.v, vfwcvt.f.xu.v, vfncvt.x.f.w, vfncvt.xu.f.w,
  vfncvt.rtz.x.f.w and vfncvt.rtz.xu.f.w, whose FP operand is binary16,
* widening FP instructions at SEW 64 and narrowing FP instructions whose
  wide operand would be wider than 64 bits,
* vfwcvtbf16.f.f.v and vfncvtbf16.f.f.w at any SEW other than 16,
* the Zvbb encodings and settings that the Bit manipulation section
  lists as illegal,
* the OP-VE encodings and the AES settings that the AES rounds section
  lists as illegal,
* floating-point instructions, the moves and FP slides included, when frm
  holds a reserved rounding mode (5 to 7),
* reductions, vcompress.vm, viota.m, vcpop.m, vfirst.m, vmsbf.m, vmsif.m
  and vmsof.m with vstart not 0.

Every other instruction starts at element vstart.

Execution
---------

An element is active when its index is in ``[vstart, vl)`` and, for a masked
instruction, its v0 bit is set. Only active elements are written.
vmv.s.x and vfmv.s.f write element 0 whenever vstart < vl. Tail
elements (index at least vl) and masked-off elements keep their old values,
in destinations of every kind, mask destinations included. With vl = 0 or
vstart at least vl an instruction writes no register and touches no memory,
and vstart becomes 0. Whole-register loads and stores use
evl = nf x 256 / EEW in place of vl and are never masked. vlm.v and vsm.v
use EEW 8 and evl = ceil(vl / 8).

The integer pipe, which also holds the multiplier and the divider,
executes its instructions in order. Independent integer work behind a
divide therefore starts only after the divide's last EG is written.

vfredusum and vfwredusum compute in exactly the order of vfredosum and
vfwredosum: the running sum starts at element 0 of vs1 and adds the active
elements in element order. When no element is active, every FP reduction
writes vs1[0] unchanged, a NaN payload included, and raises no flag.

For a mask destination the byte enables cover every byte that holds a
body bit, and the bits of masked-off elements are written with their old
value.

Each instruction writes each body EG of its destination exactly once (an EG
is 128 bits, EG ``g`` being bits ``128(g mod 2)`` up of register ``g / 2``;
a body EG holds at least one element of ``[vstart, evl)``). The write may
have every byte enable low when all its elements are masked off, unless the
destination is a mask.

For testbench monitors, every register-file write appears once on the
per-bank signals ``bank_wr_en[3:0]``, ``bank_wr_row[15:0]`` (four bits per bank),
``bank_wr_data[511:0]`` and ``bank_wr_be[63:0]`` of module ``kdy_vrf``,
where bank ``b`` row ``r`` is EG ``4r + b``. Register-file contents are not
reset.

Floating point
--------------

FP elements are IEEE 754 binary16 at SEW 16, binary32 at SEW 32 and binary64
at SEW 64. Every result is rounded once, at the precision and exponent range
of its destination format, by the instruction's rounding mode (frm, or
round toward zero for the rtz conversions). Tininess is detected after
rounding. The flags of every active element are ORed and returned with the
instruction's response. Subnormal inputs and results are handled in full at
every width, binary16 included.

NaN results are the canonical NaN of their format:

.. list-table::
   :header-rows: 1

   * - Format
     - Canonical NaN
   * - binary16
     - 0x7e00
   * - bfloat16
     - 0x7fc0
   * - binary32
     - 0x7fc00000
   * - binary64
     - 0x7ff8000000000000

Sign injection, vfmerge, vfmv.v.f, vfmv.s.f, vfmv.f.s and the FP slides
copy their operand bits unchanged.

An FP scalar operand comes from the 64-bit f[rs1] on ``dsp_rs1_i``. At SEW
64 all 64 bits are used. At SEW 32 the operand is bits 31 to 0 when bits 63
to 32 are all ones, and the canonical binary32 NaN otherwise. At SEW 16 it is
bits 15 to 0 when bits 63 to 16 are all ones, and 0x7e00 otherwise. The rule
applies to every scalar FP operand: the .vf and .wf forms (the scalar has
the SEW width also in .wf forms), vfmerge.vfm, vfmv.v.f, vfmv.s.f,
vfslide1up.vf and vfslide1down.vf. vfmv.f.s returns the element with every
bit above it set (bits 63 to 16 at SEW 16, 63 to 32 at SEW 32).

Widening instructions take binary16 sources to binary32 results at SEW 16,
and narrowing ones binary32 or 32-bit integer sources to binary16 or
16-bit integers. At SEW 8 the six legal conversions take 8-bit integers to
binary16 (vfwcvt.f.x.v, vfwcvt.f.xu.v) and binary16 to 8-bit integers
(vfncvt.x.f.w, vfncvt.xu.f.w and their rtz forms). Integer results that do
not fit saturate with NV and without NX: a NaN, +inf or too large a value
gives the largest integer, -inf or too negative a value the most negative
signed integer or 0 unsigned.

vfncvt.rod.f.f.w (SEW 16 and 32) rounds to odd: the result is the
round-toward-zero result with its lowest bit ORed with the inexact flag,
and the flags are those of round toward zero. For example, 0x3F801000 at
SEW 16 gives 0x3C01 with NX.

vfwcvtbf16.f.f.v converts bfloat16 to binary32 exactly (a signaling NaN
raises NV). vfncvtbf16.f.f.w rounds binary32 to bfloat16 by frm, with
overflow, underflow and the flags as IEEE 754 gives for an 8-bit exponent
and 8-bit precision. Both are legal only at SEW 16.

vfrec7.v and vfrsqrt7.v follow the tables and rules of RVV 1.0 at every
width, with the binary16 exponent range at SEW 16, so subnormal inputs are
normalized and vfrec7 returns subnormal results where the specification
gives them.

The FP reductions at SEW 16 sum or compare binary16 elements, and
vfwredusum and vfwredosum at SEW 16 widen each binary16 element to binary32
and add in binary32.

Binary16 work runs at these rates when no operand waits: single-width
operations four elements per cycle (an EG in two cycles), widening
operations one binary32 destination EG per cycle, and conversions at
least four elements per cycle.

The unit holds no FP scalar register. A core that uses the binary16 forms
needs Zfhmin or Zfh for its own flh, fsh, fmv.x.h and fmv.h.x, so that it
can NaN-box a binary16 value into f[rs1] and read one back from vfmv.f.s.

Bit manipulation (Zvbb)
-----------------------

Zvbb adds element-wise bit manipulation to the integer pipe. Every
instruction below is an ordinary integer instruction. It is decoded at
dispatch, starts at element vstart, writes only active elements, leaves
tail and masked-off elements undisturbed, and gets its done response at
issue. vcpop.v writes a vector of counts and has nothing to do with
vcpop.m, which returns a scalar.

.. list-table:: Encodings (major opcode OP-V, 1010111)
   :header-rows: 1

   * - Instruction
     - funct6
     - funct3
     - Bits 19 to 15
   * - vandn.vv vd, vs2, vs1, vm
     - 000001
     - OPIVV (000)
     - vs1
   * - vandn.vx vd, vs2, rs1, vm
     - 000001
     - OPIVX (100)
     - rs1
   * - vror.vv, vror.vx
     - 010100
     - OPIVV, OPIVX
     - vs1, rs1
   * - vror.vi vd, vs2, uimm6, vm
     - 01010, then uimm6 bit 5 in bit 26
     - OPIVI (011)
     - uimm6 bits 4 to 0
   * - vrol.vv, vrol.vx
     - 010101
     - OPIVV, OPIVX
     - vs1, rs1
   * - vwsll.vv, vwsll.vx
     - 110101
     - OPIVV, OPIVX
     - vs1, rs1
   * - vwsll.vi vd, vs2, uimm5, vm
     - 110101
     - OPIVI
     - uimm5
   * - vbrev8.v vd, vs2, vm
     - 010010
     - OPMVV (010)
     - 01000
   * - vrev8.v
     - 010010
     - OPMVV
     - 01001
   * - vbrev.v
     - 010010
     - OPMVV
     - 01010
   * - vclz.v
     - 010010
     - OPMVV
     - 01100
   * - vctz.v
     - 010010
     - OPMVV
     - 01101
   * - vcpop.v
     - 010010
     - OPMVV
     - 01110

Decode takes funct3, funct6 and, for OPMVV 010010 (VXUNARY0), the vs1
field together. The same funct6 values name RVV 1.0 instructions under
other funct3 values (viota.m and vid.v, vwadd.wv and vwadd.wx,
vredand.vs, vzext and vsext), and those keep their meaning. OPIVI 010100
and 010101 are both vror.vi. There is no vrol.vi, so a left rotate by an
immediate is written as vror.vi by SEW minus the amount.

Results
~~~~~~~

Element ``i`` of vs2 is ``a``, an element of SEW bits. The operand ``b``
is element ``i`` of vs1 (.vv), x[rs1] (.vx) or the zero-extended immediate
(.vi). In the table, ``rot`` is ``b`` modulo SEW, taken from the low
log2(SEW) bits of ``b``, so every other bit of ``b`` is ignored.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Result element ``i`` (SEW bits unless stated)
   * - vandn
     - ``a`` AND NOT ``b``, where ``b`` of the .vx form is the low SEW bits
       of x[rs1]
   * - vbrev.v
     - ``a`` with its SEW bits in reverse order (bit ``k`` moves to bit
       SEW - 1 - ``k``)
   * - vbrev8.v
     - ``a`` with the bits of each byte reversed, bytes in place
   * - vrev8.v
     - ``a`` with its bytes in reverse order, bits within a byte in place
       (a copy of ``a`` at SEW 8)
   * - vclz.v
     - number of zero bits above the highest set bit of ``a``, SEW when
       ``a`` is 0
   * - vctz.v
     - number of zero bits below the lowest set bit of ``a``, SEW when
       ``a`` is 0
   * - vcpop.v
     - number of set bits of ``a``
   * - vrol
     - ``a`` rotated left by ``rot``: ``(a << rot) | (a >> (SEW - rot))``,
       which is ``a`` when ``rot`` is 0
   * - vror
     - ``a`` rotated right by ``rot``
   * - vwsll
     - 2 x SEW bits: ``a`` zero-extended to 2 x SEW bits, shifted left by
       the low log2(2 x SEW) bits of ``b``, and cut to 2 x SEW bits

vror.vi takes a 6-bit amount, so ``vror.vi v4, v8, 40`` at SEW 64
rotates by 40 and at SEW 32 by 8. vwsll.vi takes a 5-bit amount, which
is also cut to its low four bits at SEW 8, so ``vwsll.vi v4, v8, 31`` at
SEW 8 shifts by 15. The .vx forms read x[rs1] whole, and only the bits
named above are used. vs1 of vwsll.vv is read at SEW, as in vwaddu.vv.

Examples at SEW 16 with ``a`` = 0x8001: vror by 17 gives 0xC000, vrol by
4 gives 0x0018, vclz gives 0, vctz gives 0, vcpop gives 2, vbrev gives
0x8001, vbrev8 gives 0x0180, vrev8 gives 0x0180, vandn.vx with x[rs1] =
0xF0F0 gives 0x0001, and vwsll by 31 gives 0x80000000.

Legality
~~~~~~~~

The single-width instructions (all but vwsll) are legal at SEW 8, 16, 32
and 64 and every LMUL that vtype allows, masked and unmasked. They follow
the rules of any single-width integer instruction: vd, vs2 and, for .vv,
vs1 must be aligned to LMUL, and vd must not be v0 when vm = 0.

vwsll follows the rules of vwaddu.vv. It is legal at SEW 8, 16 and 32 with
LMUL up to 4, so that the destination EMUL of 2 x LMUL is at most 8. vd
must be aligned to 2 x LMUL, vs2 and vs1 to LMUL, and vd must not be v0
when vm = 0. A source may overlap the destination only in the highest
LMUL registers of the destination group, and only when LMUL is at least 1
(``vwsll.vv v4, v6, v8`` at m2 is legal, ``vwsll.vv v4, v4, v8`` is not).

Every instruction also obeys the rule on a register read at two EEWs, so
``vclz.v v8, v0, v0.t`` is illegal. The following stay illegal:

* vwsll at SEW 64, or with LMUL 8,
* OPIVI with funct6 000001 (there is no vandn.vi),
* VXUNARY0 with vs1 00000, 00001, 01011, 01111 or 10000 to 11111.

Each of these raises the illegal-instruction trap of the Illegal
instructions section before any state change.

AES rounds (Zvkned)
-------------------

Zvkned adds the rounds and the key schedule of AES to the integer pipe. Its
instructions use the major opcode OP-VE (1110111), which the core sends on
the dispatch port exactly as it sends OP-V, with ``dsp_rs1_i`` and
``dsp_rs2_i`` carrying no meaning. Each instruction works on element groups
of four 32-bit elements (128 bits), so element group ``g`` holds elements
``4g`` to ``4g + 3``. Every instruction is unmasked, starts at element
vstart, writes only the element groups from vstart / 4 up to vl / 4, leaves
the other groups undisturbed and gets its done response at issue. None
raises a trap after issue.

.. list-table:: Encodings (major opcode OP-VE, 1110111, funct3 010, bit 25 = 1)
   :header-rows: 1

   * - Instruction
     - funct6
     - Bits 19 to 15
   * - vaesdm.vv vd, vs2
     - 101000
     - 00000
   * - vaesdf.vv vd, vs2
     - 101000
     - 00001
   * - vaesem.vv vd, vs2
     - 101000
     - 00010
   * - vaesef.vv vd, vs2
     - 101000
     - 00011
   * - vaesdm.vs, vaesdf.vs, vaesem.vs, vaesef.vs
     - 101001
     - 00000, 00001, 00010, 00011
   * - vaesz.vs vd, vs2
     - 101001
     - 00111
   * - vaeskf1.vi vd, vs2, uimm
     - 100010
     - uimm
   * - vaeskf2.vi vd, vs2, uimm
     - 101010
     - uimm

Results
~~~~~~~

The AES state of element group ``g`` is the old value of that group of vd,
taken as 16 bytes in memory order: byte ``j`` of the state is bits
``8j + 7`` to ``8j`` of the group, so element ``4g`` holds state bytes 0 to
3 with byte 0 in its low bits. Bytes 0 to 3 form the first column of the
state in FIPS 197, Advanced Encryption Standard, section 3.4. The round key
is group ``g`` of vs2 in a .vv form and group 0 of vs2 (elements 0 to 3)
for every group in a .vs form. The functions are those of FIPS 197,
section 5.

.. list-table::
   :header-rows: 1

   * - Instruction
     - New value of group ``g`` of vd
   * - vaesef
     - ShiftRows(SubBytes(state)) XOR key (final encryption round)
   * - vaesem
     - MixColumns(ShiftRows(SubBytes(state))) XOR key (middle encryption
       round)
   * - vaesdf
     - InvSubBytes(InvShiftRows(state)) XOR key (final decryption round)
   * - vaesdm
     - InvMixColumns(InvSubBytes(InvShiftRows(state)) XOR key) (middle
       decryption round)
   * - vaesz.vs
     - state XOR key (round zero)
   * - vaeskf1.vi
     - the AES-128 round key of round ``r`` formed from the previous round
       key in group ``g`` of vs2
   * - vaeskf2.vi
     - the AES-256 round key of round ``r`` formed from the round key
       before it in group ``g`` of vs2 and the one before that in group
       ``g`` of vd

The key schedule takes its round number ``r`` from bits 18 to 15 of the
instruction, and bit 19 is ignored. vaeskf1.vi inverts bit 3 of ``r`` when
``r`` is 0 or above 10, and vaeskf2.vi when ``r`` is below 2 or above 14,
so every encoding names a round. With the key words ``k0`` to ``k3`` of
the source group (``k0`` in its lowest element), RotWord(``w``) moving
byte 0 of ``w`` to byte 3 and the others down by one byte, SubWord
applying the S-box to each byte, and Rcon(``i``) the byte 0x01 doubled in
GF(2^8) ``i`` - 1 times (0x01, 0x02, 0x04, ..., 0x80, 0x1B, 0x36) in the
low byte of a word:

* vaeskf1.vi writes ``w0`` = ``k0`` XOR SubWord(RotWord(``k3``)) XOR
  Rcon(``r``), ``w1`` = ``k1`` XOR ``w0``, ``w2`` = ``k2`` XOR ``w1`` and
  ``w3`` = ``k3`` XOR ``w2``, ``w0`` to the lowest element.
* vaeskf2.vi takes ``k0`` to ``k3`` from vs2 and ``p0`` to ``p3`` from
  vd. It forms ``t`` = SubWord(RotWord(``k3``)) XOR Rcon(``r`` / 2) for an
  even ``r`` and ``t`` = SubWord(``k3``) for an odd one, and writes ``w0``
  = ``p0`` XOR ``t``, ``w1`` = ``p1`` XOR ``w0``, ``w2`` = ``p2`` XOR
  ``w1`` and ``w3`` = ``p3`` XOR ``w2``.

Examples, with the 16 bytes of a group in memory order, from FIPS 197,
appendices A.1 and B: vaeskf1.vi with ``r`` = 1 and vs2 =
``2b7e1516 28aed2a6 abf71588 09cf4f3c`` gives
``a0fafe17 88542cb1 23a33939 2a6c7605``, so its element 0 is 0x17FEFAA0.
vaesem.vv with vd = ``193de3be a0f4e22b 9ac68d2a e9f84808`` and that
round key in vs2 gives ``a49c7ff2 689f352b 6b5bea43 026a5049``.

Legality
~~~~~~~~

An AES instruction is legal only when all of the following hold, and
raises the illegal-instruction trap of the Illegal instructions section
before any state change otherwise:

* SEW is 32 and vill is 0,
* vm (bit 25) is 1,
* vl and vstart are multiples of 4,
* LMUL is 1/2 or more, so that one register holds a whole group (at SEW
  32, LMUL 1/4 and 1/8 already set vill),
* vd is aligned to LMUL, and so is vs2 of the .vv forms and of vaeskf1.vi
  and vaeskf2.vi,
* in a .vs form, the register vs2 is outside the vd group (at LMUL 1/2,
  vs2 differs from vd).

vd may equal vs2 in a .vv form and in the key schedule. Every other OP-VE
encoding is illegal: funct3 other than 010, funct6 other than the four
above, bits 19 to 15 of funct6 101000 other than 00000 to 00011, and of
101001 other than 00000 to 00011 and 00111. With vl = 0 or vstart at least
vl a legal AES instruction writes nothing and only clears vstart.

Memory accesses
---------------

Loads and stores touch exactly the bytes of their active elements, each
once. A read transfer of size ``s`` at address ``a`` reads bytes
``[a, a + s)``; a write reads nothing and writes exactly the bytes whose
strobe is set. Every burst is INCR, stays within one 64-byte line, and is
at most four transfers long. Reads of fully active 16-byte beats use size
16. A partly active beat is read as the naturally aligned chunks of 1, 2, 4
or 8 bytes, none wider than the data EEW, that cover exactly its active
bytes, taking the largest such chunk at the lowest remaining active byte.
Consecutive chunks of one size share a burst, which never leaves its
16-byte beat. When every element of an
access is aligned, each chunk is one element, as in earlier releases.

Elements need not be aligned to their size. An element at EEW 16, 32 or 64
whose address is not a multiple of its size is accessed like any other, in
every addressing mode, and no load or store raises an address-misaligned
trap (cause 4 or 6). Releases up to 1.3 raised that trap, and the change is
visible to software only in that the trap is gone. A read chunk of a
misaligned access can carry the end of one element and the start of the
next. An element that crosses a 64-byte line is accessed as one piece in
each line, lower line first, and an element that crosses a page is checked
on both pages before any of its bytes is accessed.

Traps of loads and stores are checked element by element in element order:

.. list-table::
   :header-rows: 1

   * - Check
     - Cause (load, store)
     - tval
   * - with translation: VA bits 63 to 38 not all equal
     - 13, 15
     - element virtual address
   * - without translation: address at or above 2^40
     - 5, 7
     - element virtual address
   * - walker page fault; U page from S or M mode without SUM; S page
       from U mode; load without R (or X with MXR); store without W; A
       clear; store with D clear
     - 13, 15
     - element virtual address
   * - walker access fault
     - 5, 7
     - element virtual address

The tval column names the element's address when the element lies in one
page. For an element or segment that crosses into the next page, tval is
the lowest virtual address of it that lies in the faulting page: its own
address for a fault on its first page, and the first byte of the second
page for a fault there (the rule of the RISC-V privileged architecture for
misaligned accesses). A fault on the second page is reported for the
element that crosses, so vstart is that element's index in both cases.

The trap reports vstart = the faulting element index. Every active element
below it has been performed (stores reach memory, loads are written), and
no younger instruction has issued. A fault-only-first load traps only when
the faulting element is element 0. A fault at any later element takes no
trap: vl becomes that element's index, elements from it on are not accessed
or written, and the response is done. Every younger instruction sees the trimmed vl. Kill does
not undo performed elements. A load that traps or is trimmed changes only
the body EGs that hold an element below the faulting one. The EGs of the
original body beyond it are still written, with every byte enable low.

Bus errors do not trap. A read beat with SLVERR or DECERR still delivers
its data to the register file.

Strided, indexed and segment accesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Element ``i`` of these accesses is a segment of nf fields (nf is 1 outside
the segment forms). The data EEW is the width field for unit-stride and
strided accesses and SEW for indexed accesses. Field ``f`` of segment ``i``
lies at the segment address plus ``f`` times the data EEW in bytes, and is
element ``i`` of register group ``vd + f`` x EMUL, where a fractional EMUL
counts as one register. A segment load writes each body EG of every field
once. The segment address is:

.. list-table::
   :header-rows: 1

   * - Access
     - Segment address of element ``i``
   * - unit-stride segment
     - base + ``i`` x nf x EEW
   * - strided
     - base + ``i`` x x[rs2], with x[rs2] signed
   * - indexed
     - base + index element ``i`` of vs2, zero-extended from the index EEW
       (the width field, independent of SEW)

A zero stride performs exactly one access per active element, and so does
a strided access with rs2 = x0. Within one load, a byte that is read again
is not read until its earlier read has returned.

Active segments (elements, when nf is 1) are coalesced into line requests.
A row ``j`` of the access holds segments ``j`` x 16 / EEW up to
``(j + 1)`` x 16 / EEW - 1, the segments whose fields lie in EG ``j`` of
each field group. Segments are merged into one request when they lie in
the same 64-byte line and their placement matches one of these patterns:

.. list-table::
   :header-rows: 1

   * - Access
     - Merged when
   * - unit-stride segment
     - they also lie in one row (a pitch of nf x EEW)
   * - strided, stride ``p`` x EEW with ``p`` from nf to 8 and above 1
     - they also lie in one row (a pitch of ``p`` x EEW)
   * - strided, nf = 1, stride EEW
     - always
   * - strided, nf = 1, stride -EEW, base a multiple of EEW
     - they also lie in one row and in one aligned 16-byte beat
   * - indexed, nf = 1
     - each index equals the first merged element's index plus EEW times
       their distance in elements
   * - indexed, nf above 1
     - they also lie in one row, and each index equals the first merged
       segment's index plus nf x EEW times their distance in elements
   * - any other stride, including zero
     - never

Inactive segments between two active ones do not stop a merge.

A segment that crosses a line is split at the line, and each piece merges
with the segments of its own line by the same rules. Because a row ends a
request, a unit-stride segment access whose base is not 16-byte aligned
reads the beat that holds a row boundary in chunks no wider than the data
EEW, and writes it in two beats with complementary strobes.

A segment that is not merged with another is still one request, or two
when it crosses a line. A request is read like a unit-stride line. Its
fully active 16-byte beats are read with size 16 and its other bytes in
chunks as above, and each write beat strobes exactly its active bytes. A
verifier can therefore rely on the following:

* a read transfer carries sixteen bytes that are all active bytes of one
  access, or only active bytes of one access, at most the data EEW of them,
  at an address that is a multiple of its size,
* when every active segment of the access lies at a multiple of the data
  EEW (and so every field is aligned), a narrow read transfer carries
  exactly one field,
* a write beat strobes only active bytes of one access, and only whole
  fields when every field of the access is aligned,
* within one request, transfers are issued at ascending addresses.

A segment is checked whole before any of its fields is accessed. The checks
of the table above apply to the page of the segment's first byte, then,
when the segment crosses into the next page, to that page. A fault at
segment ``i`` in any addressing mode leaves every field of segment ``i``
unaccessed and unwritten, every earlier active segment performed, and the
trap reports vstart = ``i`` and tval = the segment address for a fault on
its first page, or the first byte of the next page for a fault there. A unit-stride
fault-only-first segment load traps only at segment 0. A fault at a later
segment ``i`` trims vl to ``i`` instead, and no field of it or of any later
segment is written. Restarting from vstart accesses exactly the remaining
active segments.

Stride prefetcher
-----------------

The prefetcher learns the stride between successive executions of one
static unit-stride load and asks memory, ahead of time, for the lines that
the same load will read ``D`` iterations later, so that a cache below the
AXI port holds them when the demand read comes. The unit keeps no
prefetched data. A prefetch is a read of one beat whose data is dropped,
so it changes no register, no memory and no result, and none of the
ordering rules, the query port or the store and load hazards sees it.

The prefetch CSR
~~~~~~~~~~~~~~~~

``kdypf`` is CSR 0x7C0, in the custom machine-level read/write range.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Content
   * - 0
     - EN
     - 0
     - the prefetcher is enabled
   * - 2 to 1
     - DIST
     - 0
     - the distance ``D`` minus 1 (``D`` from 1 to 4)
   * - 8 to 3
     - SIZE
     - 12
     - log2 of the region size in bytes, 12 to 40. A value written below
       12 reads back as 12, and one above 40 as 40
   * - 39 to 12
     - BASE
     - 0
     - physical address bits 39 to 12 of the region base. Bits below SIZE
       are ignored and read back as zero
   * - 63 to 40, 11 to 9
     -
     - 0
     - read as zero, writes ignored

``kdypf`` reads 0x60 after reset. It is accessed like a vector CSR:
CSRRW, CSRRS and CSRRC take all 64 bits of ``dsp_rs1_i``, and the immediate
forms take uimm5, zero-extended. CSRRS and CSRRC with rs1 = x0, and CSRRSI
and CSRRCI with uimm5 = 0, do not write. The scalar result is the old
value as it reads back. CSRRS and CSRRC set or clear bits of that value,
and the new value is made legal again as the table gives. For example,
``csrrs x0, kdypf, x5`` with x5 = 0x7 on the reset value leaves 0x67, and
a CSRRW of 0xFFFF_FFFF_FFFF_FEFB leaves 0x0000_00FF_8000_00FB (SIZE 31,
so BASE keeps bits 39 to 31). The access waits at the head of the queue until
every older instruction has finished, as the vector CSRs do, and never
traps.

The region is the naturally aligned range of 2^SIZE bytes at BASE. A
physical line address ``pa`` lies in it when bits 39 to SIZE of ``pa`` and
of BASE are equal, so SIZE = 40 names all of memory. The region tells the
unit which physical addresses are memory, and a prefetch never leaves it.

Training
~~~~~~~~

A load trains the prefetcher while EN is set when it has unit-stride
addressing (vle*.v, vle*ff.v, vl<nreg>re*.v, vlm.v, and the unit-stride
segment forms with nf up to 8), has cleared translation without a trap,
and has evl above 0 and vstart below evl, where evl is the trimmed vl for
a fault-only-first load that trimmed. The mask does not matter.
Strided, indexed and zero-stride loads and every store never train. While
EN is clear nothing trains and no line is generated.

The table has four entries. Each holds an instruction word, the last base
(x[rs1], a 64-bit virtual address), a stride, a confidence ``c`` of 0, 1
or 2 and the line range of the entry's previous target with a valid bit.
A training load looks up its full 32-bit instruction word:

* On a miss it takes the entry that a round-robin pointer names, whether
  that entry is empty or not, and the pointer advances by one. The entry
  gets the word and the base, ``c`` = 0 and no previous target. No line is
  generated.
* On a hit it computes ``s`` = base - last base, modulo 2^64 and taken as
  signed, and the last base becomes the base. When ``s`` is 0 or its
  magnitude is 32,768 or more, ``c`` becomes 0 and the previous target
  invalid. When ``c`` is at least 1 and ``s`` equals the stored stride,
  the load is confident and ``c`` becomes 2. In every other case ``s`` is
  stored as the stride, ``c`` becomes 1 and the previous target invalid.

The first execution of a static load therefore takes an entry, the second
stores the stride, and the third, at the same stride, is the first
confident one. A load that hits an entry with ``c`` = 1 is a first
confident load with ``k0`` = 1, and one that hits with ``c`` = 2 is a
steady load with ``k0`` = ``D``. Five static loads that run in turn keep
replacing each other's entries, so none of them trains.

Prefetch lines
~~~~~~~~~~~~~~

The footprint length ``len`` of a training load, in bytes, is evl x nf x
EEW for unit-stride and segment loads, nreg x 32 for whole-register loads,
and ceil(vl / 8) for vlm.v. It is counted from the base, not from vstart,
so it is 1 to 256 bytes. Footprint ``k`` is the byte range from base +
``k`` x ``s`` to base + ``k`` x ``s`` + ``len`` - 1, modulo 2^64, and
footprint 0 is the load's own. The line of an address is the address with
bits 5 to 0 cleared, and the line range of a footprint runs from the line
of its first byte to the line of its last byte.

A confident load generates the lines of footprints ``k0`` to ``D`` in
increasing ``k``, and the lines of each footprint in ascending order. A
line is left out when it lies in the line range of footprint 0, of
footprint ``k`` - 1, or of the entry's previous target when that is valid.
The previous target then becomes the line range of footprint ``D``, also
when lines of it were left out or dropped.

For example, ``vle32.v`` at vl 16 (64 bytes) from 0x8000, 0x8040 and
0x8080 at ``D`` = 3 makes the third execution confident. It generates
0x80C0, 0x8100 and 0x8140, and the next execution, from 0x80C0, generates
0x8180. From 0x8010 with the same stride every footprint covers two lines,
and the third execution generates only 0x8100, 0x8140 and 0x8180, because
each other line lies in the footprint before it.

Generated lines enter an 8-entry queue, one per cycle, each with the
privilege, SUM, MXR, ASID and translation enable of the training load. A
line that finds the queue full is dropped. A load that trains while the
lines of an earlier load are still being generated ends that generation,
and the remaining lines of the earlier load are not generated.

Checks
~~~~~~

The head of the queue is looked up in the micro-TLB in a cycle in which no
instruction uses the lookup, and leaves the queue with the lookup, passed
or dropped. A prefetch never requests a walk, never changes the micro-TLB
and never faults. A line is dropped unless it passes every check that
applies:

.. list-table::
   :header-rows: 1

   * - Training load
     - The line passes when
   * - with translation
     - its virtual address is canonical (bits 63 to 38 all equal), the
       micro-TLB holds its page under the line's ASID, and the leaf lets
       the training context read: R set, or X set with MXR; A set; a U
       page only from U, or from S with SUM; a page without U only from S
       or M (M with translation is checked as S)
   * - without translation
     - its address, which is the physical address, is below 2^40
   * - either
     - its physical line lies in the region

A page that a walk has filled stays in the micro-TLB until sfence.vma, a
memory instruction with another ASID, or reset empties it, or until a walk
replaces it, which happens only when the micro-TLB already holds 16 pages.
A page that has not been walked since the micro-TLB was last emptied is
never in it, so a line on it is dropped and no walk request is seen.

Prefetch reads
~~~~~~~~~~~~~~

A line that passed waits in a one-entry register of the AXI master. It is
offered on AR only in a cycle in which the load unit has no read to offer,
EN is set, fewer than 16 prefetch reads are outstanding and no demand read
holds read ID 15. A prefetch read has these fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ARID
     - 15
   * - ARUSER
     - 1
   * - ARADDR
     - the physical line address (bits 5 to 0 zero)
   * - ARLEN, ARSIZE, ARBURST
     - 0, 16 bytes, INCR (one beat)
   * - ARCACHE
     - 0011, as for demand reads
   * - ARPROT
     - ``{1'b0, 1'b1, priv != U}`` with the privilege of the training load

A prefetch read is outstanding from AR until its R beat, and up to 16 may
be outstanding. The slave returns the reads of one ID in order, as AXI
requires, so each R beat with ID 15 that arrives while a prefetch read is
outstanding answers the oldest one. Its data is dropped and reaches no
register, but the beat takes one R cycle with ``m_axi_rready_o`` as usual.
Demand reads use IDs 0 to 14 and use ID 15 only while no prefetch read is
outstanding. While a demand read with ID 15 is outstanding, no prefetch
read is offered.

An SLVERR or DECERR on a prefetch beat is reported on ``berr_valid_o``
like any other R error, with ``berr_addr_o`` = the line address,
``berr_write_o`` = 0 and ``berr_pf_o`` = 1. It has no other effect. A
later demand read of the same line gets its own response and, if that is
an error too, its own report with ``berr_pf_o`` = 0.

Flush
~~~~~

Every instruction that writes ``kdypf``, also with the value it already
holds, and every sfence.vma flushes the prefetcher: the table is emptied,
and every line that has not yet been offered on AR is dropped, wherever it
waits (in generation, in the queue, in the lookup or in the one-entry
register). The flush takes effect no later than the cycle in which the
instruction's response is first offered, so no line generated by an older
load is offered on AR after that cycle. Prefetch reads already offered on
AR complete as usual. A CSR access to ``kdypf`` that does not write does
not flush, and neither does ``kill_i``: an instruction that trapped never
trained, and the lines and entries of older loads stay valid.

Exact and free behaviour
~~~~~~~~~~~~~~~~~~~~~~~~

The lines that a training load generates and their order are exact, and
so are the checks, the fields and ID use of every prefetch read, the limit
of 16 outstanding, the flush, the error reports and ``idle_o``. Prefetch
reads appear on AR in the order in which their lines were generated, and a
line is read at most once per generation.

The cycle in which a line reaches AR is free, and so is the way prefetch
reads interleave with demand reads and writes. Under load, which lines a
full queue or an ended generation drops therefore depends on timing. A
line that a later training load generates again can be read again. When
the queue is empty as a training load starts generating, the load generates
at most eight lines that pass the checks, and no other load trains and no
flush comes before they have reached AR, every one of them is read.

The core's duties
~~~~~~~~~~~~~~~~~

The core checks the privilege of CSR 0x7C0 as it does for every
machine-level CSR, and sends an access to ``kdypf`` only when it executes
in M-mode. The unit never checks ``dsp_priv_i`` for it, because that port
carries the privilege of data accesses, which mstatus.MPRV can change, so
an M-mode access with MPRV set and MPP = S or U is performed like any
other. Firmware names the region before it sets EN, so that a prefetch
never reaches a device.

Rates
~~~~~

The rates are measured in the harness's cold-line memory: the first read
of a line answers after 80 cycles and makes the line warm, a read of a warm
line answers after 24 cycles, and writes answer after 24 cycles and make
the line warm, with no backpressure. The region is all of memory.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Test
   * - a+b=c over 4,096 elements (64 strips at e32 m8), cold lines at
       ``D`` = 3, against the same loop with the prefetcher enabled and
       every line warm
     - at most 125 % of the warm cycles
     - ``prefetch_rate``
   * - the same loop at ``D`` = 1, 2 and 4, and with the prefetcher
       disabled
     - none (given beside it)
     - ``prefetch_rate``
   * - 64 rows of ``vle8.v`` at m1 with a 1,000-byte pitch, cold lines,
       and the share of demand lines whose prefetch came first
     - none (measured)
     - ``prefetch_rate``
   * - the first release's targets in the fixed 24-cycle memory, with the
       prefetcher enabled over all of memory
     - a+b=c within 240 cycles, ``vluxei32.v`` at m8 at 0.5 elements per
       cycle or more, the chained ``vadd`` within 4 cycles
     - ``abc_loop``, ``vluxei32_rate`` and ``chain_timing`` with the
       prefetcher enabled

Ordering
--------

.. list-table::
   :header-rows: 1

   * - When these meet
     - Outcome
   * - a vector load after an older vector store to an overlapping byte
     - the load returns the store's data
   * - a vector store after an older vector load of the same byte
     - the load returns the old data
   * - two vector stores to one byte
     - the younger store's data, and within one store the highest active
       element, is left in memory. This holds for unordered indexed
       stores with duplicate addresses too.
   * - the elements of a strided, indexed or segment access
     - AR or AW requests are issued in element order, and the fields of a
       segment in field order, for unordered indexed accesses too. A
       coalesced request carries its elements at ascending addresses,
       which is their element order except for a stride of -EEW
   * - two vector loads of one byte
     - the younger load never returns an older value than the older load
   * - a vector instruction and an older vset or fault-only-first trim
     - the vector instruction uses the new vl and vtype
   * - an R error and a B error in the same cycle
     - both are reported, one per cycle in either order, and while a
       report waits, ``m_axi_rready_o`` or ``m_axi_bready_o`` of its
       channel is low
   * - dispatch and kill in one cycle
     - the dispatched instruction is flushed
   * - a memory instruction and an ASID other than the micro-TLB's
     - the micro-TLB is emptied before the lookup
   * - a prefetch read and a demand read or write of the same line
     - no result changes, and their order on AXI is free
   * - a prefetch line and a load that needs the lookup
     - the load wins, and the line waits in the queue
   * - a prefetch line and a demand read offered in the same cycle
     - the demand read goes, and the line waits in its register
   * - a demand read and prefetch reads for read ID 15
     - the demand read takes ID 15 only while no prefetch read is
       outstanding, and no prefetch read is offered while it is
   * - a write to ``kdypf`` or sfence.vma and a line not yet offered on AR
     - the line is dropped

Query port. The core asks before every scalar load or store that is younger
than a vector memory instruction it has dispatched, and holds the scalar
access while the answer is a hit. ``qry_hit_o`` is high in the cycle after
the query when any byte line (64 bytes) touched by the scalar access is the
line of a vector store that has no B response yet, or of a vector load that
has not had its last R beat for that line, or when any vector load or store accepted by the
dispatch port up to and including the query cycle has not yet finished
translation in the unit (which can come before its response is sent).
Loads and stores query with the same rule. An
instruction that kill flushes counts as pending until the kill. A load line
may go on hitting after its last R beat, until the load has written that
data to the register file, so a late hit only delays the scalar access.

The core's own duties. The core dispatches a vector load or store only once
every older scalar store is visible to other agents and every older scalar
load has its data. This keeps an older scalar access from waiting on the
query port for a younger vector access, which could deadlock.

Idle
----

``idle_o`` is high when the dispatch queue is empty, no instruction is in
flight, no AXI access is outstanding (prefetch reads included) and no
prefetch line waits in generation, in the queue, in the lookup or in the
one-entry register. A trained table alone does not hold it low. The core
uses it for fence and context switch.

Reset
-----

While ``rst_ni`` is low every valid and ready output is low. Reset sets
vtype.vill = 1 and every other vtype bit to 0, vl = 0, vstart = 0, vxrm = 0,
vxsat = 0 and ``kdypf`` = 0x60 (EN clear), and empties the queues, the
in-flight table, the micro-TLB and the prefetcher's table, queue and
register.
The unit has one clock domain and one reset. ``rst_ni`` may fall at any
time and must rise synchronously to ``clk_i``, not before a rising edge and
within 30% of the period after it, as from a reset synchronizer clocked by
``clk_i``, because the unit has no synchronizer of its own. The core, the
walker and the AXI slave are reset with it, so nothing is outstanding on any port after
reset. ``dsp_ready_o`` is high in the first cycle after ``rst_ni`` rises,
and an instruction offered then is accepted.
