Test plan
=========

The unit is verified against the interface specification by the
transaction-level model in ``dv/model`` and the top-level harness in
``dv/tb``, which checks every response, every register-file write, every bus
byte and the final memory. The scoreboard, the address check, the reorder
buffer and the instruction decoder also have testbenches of their own in
``dv/unit``, and every unit carries bound checkers from ``dv/sva`` in every
simulation. ``dv/tb/README.rst`` lists the top-level tests and what each one
covers, and ``make test`` runs all of them.

Generated programs are also run on Spike and replayed through the harness,
and every register write, the vector CSRs, the flags and the final memory
are compared with Spike's (``dv/golden/README.rst``). Each instruction class
joins that sweep in the landing that builds it.

Strided, indexed and segment accesses
-------------------------------------

Each case below is a top-level test in ``dv/tb/tests.txt``. The model gives
the expected registers, bytes and responses. The harness also checks that
the AR and W beats of every strided, indexed and segment access carry its
fields in element order and then field order, ordered and unordered
indexed alike, that each read transfer moves exactly one field or sixteen
active bytes of one access, that each W beat strobes only whole fields of
one access, and that a byte is not read again while its earlier read is outstanding,
within one load as well.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Expected outcome
   * - ``segment_restart``
     - ``vlseg8e8.v`` to ``vlseg8e64.v`` at m1 with one segment straddling
       a 4 KB page that faults, the matching ``vsseg8`` stores across
       another such page, and a ``vlsseg4e16.v`` and a ``vsoxseg3ei32.v``
       whose later fields land on such a page; each page is mapped after the
       trap and the instruction is dispatched again
     - the trap reports the straddling segment as vstart and its first
       field on the faulting page as tval, and the restart accesses exactly
       the remaining active segments
   * - ``ff_element``
     - ``vle8ff.v`` to ``vle64ff.v`` with element 37 (element 20 at e64)
       first on a faulting page, then the same load with element 0 on it,
       masked and unmasked, and ``vlseg2e8ff.v`` in both places
     - vl is trimmed to 37 with a done response and a younger ``vadd``
       uses it, while the element-0 fault traps with vstart 0 and leaves vl
   * - ``stride_x0``
     - ``vlse`` and ``vsse`` with rs2 = x0 at every EEW and LMUL, masked
       and unmasked, with vstart, and two-field strided segments
     - one access per active element, the store leaving the highest active
       element in memory
   * - ``stride_zero_reg``
     - the same program with the stride in x13 holding zero
     - as for rs2 = x0
   * - ``stride_negative``
     - the same program with strides of -1 to -8 elements, then translated
       strided accesses that cross 4 KB pages downwards
     - elements at base + i x stride, in element order
   * - ``index64_sew8``
     - ``vluxei64``, ``vloxei64``, ``vsuxei64`` and ``vsoxei64`` at e8 with
       LMUL 1, 1/2, 1/4 and 1/8 (index EMUL 8, 4, 2 and 1), then
       ``vluxei64.v`` at e8 m2 and an index group at v20 with EMUL 8
     - every 64-bit index is used whole, and the last two are illegal
       instructions
   * - ``index_duplicates``
     - ``vsuxei`` with indices folded onto a few addresses at five SEW and
       index EEW pairs, then ``vle`` and ``vluxei`` of those bytes
     - memory keeps the highest active element of each address, and both
       loads return it only after the store's B responses
   * - ``index_order``
     - ordered and unordered indexed loads and stores, and ordered indexed
       segments, with indices over four lines, at random SEW, LMUL and index
       EEW, masked at random, under random and fixed memory
     - AR and W beats in element order
   * - ``segment_field_fault``
     - unit-stride, strided and indexed segment loads and stores whose
       fault is at field 1 or 2 of a segment, each load followed by a
       whole-register store of its fields
     - no field of the faulting segment is read, written or stored, and
       vstart is its segment index
   * - ``index_empty_body``
     - indexed loads and stores with vl = 0 or vstart at or past vl, at
       random SEW, index EEW and nf, behind loads of other registers
     - no access and no register write, vstart 0 afterwards, and no hang
   * - ``segment_chain``
     - ``vlseg2e32.v`` to ``vlseg4e32.v`` at e32 m2 from a quiet unit,
       each followed by a ``vadd.vv`` that reads the last field, against the
       fixed 24-cycle memory
     - the ``vadd`` writes its first EG before the load writes its last
   * - ``vluxei32_rate``
     - three ``vluxei32.v`` at m8 with random indices over 64 KB, back to
       back from a quiet unit, against the fixed 24-cycle memory
     - at least 0.5 elements per cycle between the first and the last
       register-file write of the three loads
   * - ``stride_coalesce``
     - ``vlse`` and ``vsse`` at EEW 8 to 64 and m8 with a stride of one
       element, from line-aligned bases, unmasked
     - one AR burst and one AW burst per 64-byte line, four of each per
       access
   * - ``random_access``, ``random_access_xlate``,
       ``random_access_errors``, ``reset_access``
     - the generated programs of ``random``, ``random_xlate``,
       ``random_errors`` and ``reset_traffic`` with strided, indexed,
       segment and fault-only-first segment accesses mixed in, every EEW,
       nf 2 to 8, fractional LMUL to 8, vl 0 to VLMAX, masked and unmasked
     - as the model gives

The address check testbench mixes strided accesses, ordered and unordered
indexed accesses, and unit-stride, strided, indexed and fault-only-first
segments into half of its random instructions. Its strides include zero,
one element, minus one element, the pitched strides of nf to 8 elements,
page-sized and random ones, and its index patterns include contiguous
segments. Its reference builds one piece per segment and line, with the
line, byte enables, ``dst_off``, pitch and reversal flag of a line request
(Keady-VPU microarchitecture, Memory path). The checker joins every run of
consecutive pieces that the merge rule allows (one virtual line, one
``dst_off``, one row when pitched or reversed, one beat when reversed),
across masked gaps too, and
``last`` must be on the final piece. A fault always ends with an empty
request. Every field of a segment is checked before any piece of it, so a
fault at a later field sends nothing of that segment.

Directed runs measure the outcome latency of an aligned vle32.v at m8,
vlseg4e16.v (32 segments), vlseg3e8.v (85 segments, two of them crossing a
line), vlse32.v with a stride of 16 (pitched) and vlse64.v with a stride of
-8 (reversed). Each must finish within 8 cycles of one cycle per segment
plus one per line crossing.

For indexed accesses the testbench plays the scoreboard and the register
file. Each EG of the index group is ready after a random delay, a read is
granted in seven cycles of ten and its data arrives in the next cycle. The
unit must check an index EG, and see it ready, before it reads it, must
stay within the index group, and must never read an EG below the index
progress it has reported. The run fails when no segment is split by a page
or crosses a line, no later field faults, no index EG is read, nothing is
merged, or no pitched access, reversed access or row split of a line is
drawn. ``+unit_only`` leaves out the new accesses.

``+index_vstart`` adds indexed accesses with vl = 0 and a vstart past the
index group, which the dispatch unit never sends to the address check.
An earlier address check read an index EG outside the group for them.
``make test`` runs the testbench a second time, at seed 2, with this option.

The row image testbench (``dv/unit/ldu_row``) drives ``kdy_ldu_row`` alone.
It fills a reference row for every EEW, pitch and field count, and then
for 2,000 random layouts with inactive elements, sends the row as windows
of 1 to 16 positions in random order with stray data on the lanes that are
not enabled, and writes it out field by field. Every field byte and enable
must match the reference, no enable may remain after the row, and a reset
in the middle of a row must clear every enable.

Floating-point cases
--------------------

Every FP result and flag is checked against the model, whose arithmetic
``make model-test`` compares with softfloatpy over random and special
operands in every rounding mode. The FMA testbench (``dv/unit/fma``) checks
``kdy_fpu_fma`` alone against softfloatpy vectors. The top-level tests below
each target one rule.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Expected outcome
   * - ``fp_arith``
     - every FP-pipe instruction in every form at e32 (m1/2 to m8) and e64
       (m1 to m8), masked at random, frm stepping through 0 to 4, with
       special values merged into the sources and vstart set now and then
     - results and flags of the model
   * - ``fp_eew``
     - every conversion and one instruction of each other kind at e8, e16,
       e32 and e64 and every legal LMUL
     - ``vfwcvt.f.xu.v``, ``vfwcvt.f.x.v``, ``vfncvt.xu.f.w``,
       ``vfncvt.x.f.w`` and the ``rtz`` narrowing forms are legal at e16
       because their FP operand is binary32; an FP operand of 8, 16 or 128
       bits is illegal
   * - ``fp_frm``
     - six FP instructions under frm 0 to 7, then frm 7 at vl = 0 and frm 6
       with vstart at vl
     - frm 5 to 7 raise illegal instruction for every FP instruction, also
       when no element would run, and leave vstart unchanged
   * - ``fp_nanbox``
     - .vf forms, ``vfmv.v.f``, ``vfmerge.vfm``, compares and widening .vf
       forms at e32 with bits 63 to 32 of the scalar 0, 0xFFFFFFFE,
       0x7FFFFFFF or 0x12345678, and at e64
     - a binary32 scalar that is not NaN-boxed reads as 0x7fc00000; a
       binary64 scalar is taken whole
   * - ``fp_fflags``
     - one instruction per flag (NV, DZ, OF, UF, NX), then an exact one,
       then masked-off signaling NaNs, at e32 and e64, and narrowing
       conversions that overflow and underflow
     - each response carries only the flags its own instruction raised
   * - ``fp_chain``
     - a load feeding ``vfcvt``, ``vfmul.vf``, an integer add and stores at
       LMUL 1 to 8
     - register writes and memory of the model
   * - ``fp_reduction``
     - every FP reduction at e32 and e64, every LMUL, masked at random,
       then vl = 0, vstart not 0 and every element masked off
     - sums in element order from vs1[0]; vstart not 0 is illegal; vl = 0
       writes nothing; no active element leaves vs1[0]
   * - ``fp_age``
     - FP-pipe instructions right behind FP reductions and reductions right
       behind FP-pipe instructions, then the dot product ``vle32.v``,
       ``vle32.v``, ``vfmul.vv``, ``vfredusum.vs`` over two strips
     - every instruction finishes with the model's results; no deadlock
   * - ``random_fp``, ``random_fp_red``
     - generated programs of FP instructions at e32 and e64 (now and then
       e8 or e16) with loads, stores and integer ops on the same registers,
       random frm (rarely 5 to 7) and vstart; ``random_fp_red`` adds the FP
       reductions
     - results and flags of the model
   * - ``random_fp_reset``
     - a generated FP program with four resets in mid-traffic, each followed
       by a dispatch in the first cycle
     - the dispatch in the first cycle after reset is taken, and every
       later response and register write matches the model

Arithmetic and permute cases
----------------------------

The fixed-point, multiply, divide, widening and narrowing instructions and
the permute pipe have the directed tests below, and the generated programs
``random_arith`` and ``random_arith_xlate`` mix every one of these
instructions with the integer and memory instructions at SEW 8 to 64, LMUL
1/8 to 8, masked and unmasked, with vl from 0 to VLMAX, every vxrm and
random vstart writes. Their sources are often the destination of the
instruction just before, so that they chain into and out of each pipe.
Expected values come from the model, whose own self-test
(``make model-test``) checks each family against cases worked out by hand
from the ISA text.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Expected outcome
   * - ``vxrm_modes``
     - under each vxrm, averages of 2.5 and 3.5, scaling shifts of 11, 10,
       9 and -11 by two, a ``vsmul`` product of 1.5 and narrowing clips of 0x18 by
       four, at every SEW
     - the rounding of RVV 1.0 section 4 for each mode
   * - ``vxsat_sticky``
     - a saturating ``vsadd`` followed by one that does not saturate, a
       masked ``vsadd`` whose only saturating elements are masked off, then
       ``vsaddu``, ``vssubu``, ``vssub``, ``vsmul``, ``vnclipu`` and
       ``vnclip``, each read back through vxsat and vcsr
     - each response reports only its own saturation, and vxsat stays set
       until a CSR write clears it
   * - ``vsmul_min``
     - ``vsmul`` of the most negative value by itself, .vv and .vx, at every
       SEW and vxrm, LMUL 1 and 8
     - the largest positive value and vxsat set
   * - ``divide_corners``
     - ``vdivu``, ``vdiv``, ``vremu`` and ``vrem`` by zero and of the most
       negative value by -1, .vv and .vx, at every SEW
     - all ones or -1 for a quotient by zero, the dividend for a remainder
       by zero, the dividend and 0 on overflow
   * - ``widen_m4``
     - every widening instruction at LMUL 4 (destination LMUL 8), then a
       narrowing clip back and a widening multiply stored to memory
     - model results, 16 destination EGs each
   * - ``narrow_overlap``
     - ``vnsrl``, ``vnsra``, ``vnclipu`` and ``vnclip`` with vd equal to
       vs2, at LMUL 1/4 to 4
     - legal, and each element reads its source before it is overwritten
   * - ``div_m8_cycles``
     - one ``vdiv.vv`` at LMUL 8 for each SEW, from an idle unit
     - model results; prints the cycles from dispatch to the last write and
       fails when a divide takes less than one cycle per element
   * - ``div_then_int``
     - an m8 ``vdivu`` followed back to back by three independent integer
       instructions
     - none of them writes before the divide's last EG, because the integer
       pipe executes in order
   * - ``scalar_vl0``
     - ``vsetivli`` with AVL 0, then ``vfirst.m``, ``vcpop.m``,
       ``vmv.x.s``, ``vmv.s.x``, ``vfmv.f.s`` and ``vfmv.s.f``
     - scalar results -1, 0 and element 0 (sign-extended or NaN-boxed), no
       register write, vstart 0
   * - ``gather_past_vlmax``
     - ``vrgather`` (.vv, .vx, .vi) and ``vrgatherei16`` with indices from 0
       to three times VLMAX, masked and unmasked
     - zero for every index at or past VLMAX
   * - ``slideup_past_vl``
     - ``vslideup`` with offsets equal to vl, past vl and 2^64 - 1, and with
       vstart set
     - every body EG written, with no byte enabled below the offset
   * - ``compress_zero_mask``
     - ``vcompress.vm`` with an all-zero and an all-one mask at LMUL 1 and 8
     - an all-zero mask writes every body EG with no byte enabled
   * - ``gather_war``
     - integer instructions that write the data and index sources of an
       older ``vrgather``, the source of an older slide and the sources of
       an older reduction, dispatched back to back
     - the older instruction reads the old values
   * - ``permute_rate``
     - slides and whole-register moves at LMUL 8 from an idle unit, then
       ``vrgather.vv``, ``vcompress.vm`` and ``vredsum.vs`` at LMUL 8
     - one EG written per cycle from the first write to the last for the
       slides and moves; the elements per cycle of the others are printed
   * - ``arith_illegal``
     - widening at LMUL 8 or SEW 64, misaligned wide and narrow groups, the
       overlaps that RVV 1.0 section 5.2 forbids, masked writes to v0,
       reserved encodings (masked ``vcompress``, ``vmv.s.x`` and mask
       logic, ``vmv3r.v``, ``vid.v`` with vs2 not v0), vstart not 0 before
       each instruction that forbids it, FP moves at SEW 16 and vill
     - illegal instruction, with vstart, vl and vtype unchanged
   * - ``random_arith``, ``random_arith_xlate``, ``random_fixed_mul``
     - the generated programs (``random_fixed_mul`` leaves out the permute
       pipe's instructions), with vstart not 0 before reductions,
       ``vcompress``, ``viota``, ``vcpop.m``, ``vfirst.m`` and
       ``vmsbf/sif/sof``
     - model results, and an illegal instruction for vstart not 0 where
       RVV 1.0 requires it
