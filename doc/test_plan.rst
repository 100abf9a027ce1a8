Test plan
=========

The unit is verified against the interface specification by the
transaction-level model in ``dv/model`` and the top-level harness in
``dv/tb``, which checks every response, every register-file write, every bus
byte and the final memory. The scoreboard, the address check, the reorder
buffer and the instruction decoder also have testbenches of their own in
``dv/unit``, and every unit carries bound checkers from ``dv/sva`` in every
simulation. The decoder testbench also drives the legality check under a
random vtype and requires it to refuse every word that its own statement of
the two-EEW source rule finds. It also runs hand-written cases of that
rule, legal and illegal, most illegal ones beside a legal twin.
``dv/tb/README.rst`` lists the top-level tests and what each one covers, and
``make test`` runs all of them. The scoreboard and the reorder buffer are
also proved with their own checkers at reduced table sizes, and checked to a
bounded depth at the shipped sizes (``formal/README.rst``, ``make formal``).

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

The tests marked with a bus shape below also hold each access to its line
requests. The model numbers the requests of every access from the
coalescing table of the specification (rows, lines and merge patterns), and
the harness works out from them the size-16 reads (the fully active beats of
each request), the element reads (every other active field) and, for a
store, each W beat with its strobe. It compares these with the transfers that
the AXI monitor saw, as multisets of beat addresses, and fails on any
difference or on a read that is neither. Because the specification does not
say whether a segment that crosses a line joins the requests of the two
lines or stands alone, both outcomes are worked out and either one passes;
the test prints how many accesses fitted only one of them. Within one
request the bursts must reach ascending addresses, and requests must come in
element order. ``--shape`` adds the check to any test, and ``--no-shape``
takes it off so that only the data and order checks remain.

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
   * - ``segment_coalesce``
     - unit-stride segment loads and stores at nf 2 to 8 and EEW 8 to 64,
       twice each, at random LMUL and vl, with line-aligned, beat-aligned,
       EEW-aligned bases and bases that put the first segments across a
       line, masked at random and with sparse masks, then 48-byte and
       80-byte rows placed across line boundaries; bus shape
     - the model's data and bytes, and the transfers of the coalescing
       table
   * - ``segment_vstart``
     - 48 segment loads and stores, each from a vstart inside a row
     - only the remaining active segments are accessed, with the transfers
       of the coalescing table
   * - ``segment_page``
     - ``vlseg8`` and ``vsseg8`` at EEW 8 to 64 with one active segment
       straddling a 4 KB page that faults, masked and unmasked, each fixed and
       resumed from vstart, and the same across two mapped pages of other
       frames
     - a trap at the straddling segment, 16 restarts, then exactly the
       remaining segments, with the transfers of the coalescing table
   * - ``stride_pitch``
     - strided loads and stores with a stride of q x EEW for q = 1 to 8 and
       nf from 1 to q, at every EEW, plus one stride past 8 elements and an
       nf = 3 segment at a stride of 2 elements
     - merged runs for q from nf to 8, one request per segment otherwise
   * - ``stride_gaps``
     - 40 strided segments (nf 2 to 4, q from nf to 8) under sparse or
       random masks
     - masked-off segments stay inside their row's request and are not
       accessed
   * - ``stride_descending``
     - a stride of -EEW from every element offset in a beat at every EEW and
       random LMUL, loads and stores, sometimes masked or from vstart, loads
       at m8 with vl = VLMAX / 2 + 1 from every element offset in a beat,
       then nf = 2 at -EEW and nf = 1 at -2 x EEW
     - one request per aligned beat and row, read at ascending addresses;
       the last two never merge
   * - ``stride_zero_shape``
     - 32 loads and stores with a zero stride in x13 or rs2 = x0, nf 1 to 4
     - one request per active segment, so a segment that fills an aligned
       beat is one size-16 read
   * - ``index_pitch``
     - 48 indexed loads and stores, ordered and unordered, nf 1 to 8, at
       every SEW and index EEW, with indices i x nf x SEW from ``vid.v`` and
       ``vmul.vx``, and in every third trial a few indices moved off the step
     - runs break exactly where an index leaves the step
   * - ``coalesce_fault``
     - translated unit-stride segments, strides of q x EEW, a stride of
       -EEW running down a page and indices stepping by nf x SEW, each with
       a page fault inside a run; three rounds fixed and resumed, one with an
       access fault left trapped
     - earlier segments performed, the faulting one untouched, the restart
       accesses the rest, and every part keeps the transfers of the table
   * - ``coalesce_errors``
     - 64 accesses of the patterns above with 15 % bus errors, slow windows
       and W gaps
     - as the model gives, one report per error
   * - ``segment_rate``
     - ``vlseg4e8.v`` at m2, ``vlseg2e32.v`` at m4, ``vlseg2e8.v`` at m4,
       ``vlseg8e8.v`` at m1, ``vlseg3e16.v`` at m2, ``vlseg8e64.v`` at m1 and
       ``vle8.v`` at m8 for reference, each unmasked at VLMAX from a quiet
       unit against the fixed 24-cycle memory
     - prints segments and bytes per cycle from dispatch to the later of the
       response and the last register-file write; there is no required
       figure
   * - ``random_coalesce``, ``random_coalesce_xlate``,
       ``random_coalesce_errors``
     - the generated programs of ``random_access`` in which most memory
       steps are unit-stride segments (fault-only-first among them),
       strides of q x EEW, a stride of -EEW or indices stepping by nf x SEW,
       masked and unmasked, fractional LMUL to 8, vl 0 to VLMAX,
       untranslated, translated with faults, and with bus errors; bus shape
     - as the model gives, with the transfers of the coalescing table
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
operands in every rounding mode, in binary16, binary32 and binary64 and for
the bfloat16 conversions. softfloatpy has no round-to-odd mode, so the
expected ``vfncvt.rod.f.f.w`` result is the round-toward-zero result with
the inexact flag ORed into its lowest bit, with the flags of round toward
zero. softfloatpy has no estimate instructions either. Every binary16
operand of ``vfrec7.v`` and ``vfrsqrt7.v`` is therefore checked against the
binary32 estimate of the same value, which shares its table index and
unbiased exponent, and a reciprocal past the binary16 range must overflow
by the rounding mode. The FMA testbench (``dv/unit/fma``) checks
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
     - every FP instruction is legal at e16; at e8 only ``vfwcvt.f.x.v``,
       ``vfwcvt.f.xu.v``, ``vfncvt.x.f.w``, ``vfncvt.xu.f.w`` and their
       two ``rtz`` forms are, because their FP operand is binary16; the
       bfloat16 conversions are legal only at e16; an FP operand of 8 or
       128 bits is illegal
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
   * - ``fp_estimate``
     - ``vfrec7.v`` and ``vfrsqrt7.v`` at e32 and e64, LMUL 8, on 1.0 and
       2.0 with every value of the upper seven significand bits, then on
       subnormal and negative operands, then ``vfsqrt.v`` and both
       estimates of infinities, zeros and NaNs
     - every entry of both estimate tables and every special operand gives
       the model's result and flags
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
   * - ``fp16_sweep``
     - every FP instruction in every form, the reductions included, at e16
       from mf4 to m8, and the six conversions of e8 from mf8 to m4, masked
       at random, frm stepping through 0 to 4, with special binary16 values
       merged into the sources and vstart set now and then
     - results and flags of the model
   * - ``fp16_estimate``
     - ``vfrec7.v`` and ``vfrsqrt7.v`` at e16 m8 on every binary16 bit
       pattern, 128 at a time, with frm stepping through 0 to 4, then
       ``vfrec7.v`` on the 256 smallest subnormals of each sign under each
       of the five modes
     - every estimate and its flags as the model gives them, subnormal
       results and overflow by the rounding mode included
   * - ``random_fp16``, ``random_fp16_red``
     - generated programs whose FP instructions run mostly at e16 (mf4 to
       m8) and at e8, where they keep to the six conversions but for a few
       illegal encodings, with some e32 and e64, masked and unmasked, random
       frm and vstart, and scalar operands of which about one in twelve is
       not NaN-boxed (random bits 31 to 16 under a binary32 box, one clear
       bit anywhere from 16 to 63, or bits 63 to 16 all zero);
       ``random_fp16_red`` adds the FP reductions
     - results and flags of the model, the canonical NaN 0x7e00 for a
       scalar that is not NaN-boxed

Half-precision and bfloat16 cases
---------------------------------

Binary16 at SEW 16, the six conversions at SEW 8 and the bfloat16
conversions have the directed tests below. Each is checked against the
model like every other test. The golden program ``cases_half`` runs the
same values on Spike (``dv/golden/README.rst``), so the results named here
are also checked against an ISA simulator.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Expected outcome
   * - ``half_byte_convert``
     - ``vfwcvt.f.x.v``, ``vfwcvt.f.xu.v``, ``vfncvt.x.f.w``,
       ``vfncvt.xu.f.w`` and both ``rtz`` forms at e8 from mf8 to m4, at
       VLMAX and masked below it, the ``x.f`` forms under frm 0 to 4, on
       binary16 values around the int8 and uint8 limits, NaNs and
       infinities, then ``vfncvt.rtz.x.f.w`` at e8 mf2 on 0xC580
     - all six are legal at SEW 8; 0xC580 (-5.5) gives 0xFB with NX;
       out-of-range values saturate with NV and without NX
   * - ``half_round_odd``
     - ``vfncvt.rod.f.f.w`` at e16 (mf4 to m4) and e32 (mf2 to m4) under
       frm 0 to 4, on exact, inexact, overflowing, tiny and NaN sources,
       starting with 0x3F801000 at e16 mf2
     - 0x3F801000 gives 0x3C01 with NX; every result is the
       round-toward-zero result with its lowest bit ORed with the inexact
       flag, with round-toward-zero flags, whatever frm holds
   * - ``half_nanbox``
     - ``vfwadd.wf``, ``vfmerge.vfm``, ``vfadd.vf``, ``vfmv.v.f``,
       ``vfmv.s.f``, ``vfslide1up.vf``, ``vfslide1down.vf``,
       ``vfwadd.vf`` and ``vfwmacc.vf`` at e16 with f[rs1] =
       0x0000_0000_0000_3C00, boxed, boxed only above bit 31, and with
       one bit of the box clear, then ``vfmv.f.s`` at e16, e32, e64 and
       at vl = 0
     - a scalar whose bits 63 to 16 are not all ones reads as 0x7e00;
       ``vfmv.f.s`` returns element 0 with every bit above it set, also at
       vl = 0
   * - ``half_mixed``
     - e16, e32 and e64 FP instructions chained back to back through the
       same registers; ``vfredusum``, ``vfredosum``, ``vfredmax`` and
       ``vfwredusum`` at e16 behind a running ``vfmacc.vv`` at e32 m8; a
       misaligned load that completes behind ``vfmacc`` e16 m8 and
       ``vfdiv`` e16, then a load across 2^40 that traps, with binary16
       work behind it; an FP instruction at e8 and one with frm 7
       behind binary16 work
     - every result matches the model; each trap is taken after the older
       binary16 work finishes and the killed instructions leave no write
   * - ``half_rate``
     - ``vfmacc.vv`` and ``vfadd.vv`` at e16 m8, ``vfcvt.f.x.v`` at e16
       m8, ``vfwmacc.vv`` and ``vfwcvt.f.f.v`` at e16 m4 and
       ``vfncvt.f.f.w`` at e16 m4, each from a quiet unit with the fixed
       memory; the test prints the cycles from dispatch to the first and
       last register-file write and the elements per cycle
     - at least four elements per cycle from the first to the last write
       (the first EG's elements left out): an EG every two cycles for
       single-width work, a binary32 EG every cycle for widening work
   * - ``half_bfloat``
     - ``vfncvtbf16.f.f.w`` and ``vfwcvtbf16.f.f.v`` at e16 (mf4 to m4)
       under frm 0 to 4 on NaNs with payloads, signaling NaNs, the largest
       binary32 values, ties, bfloat16 subnormals and binary32 values
       below them, masked and unmasked; then frm 5, e32, e8, and EMUL 16
     - NaN results are 0x7fc0 (0x7fc00000 for the widening form, with NV
       for a signaling NaN); overflow and underflow follow frm; frm 5,
       every SEW other than 16 and EMUL 16 raise illegal instruction
   * - ``half_overlap``
     - every widening FP form from binary16 and binary32 (``vfwadd``,
       ``vfwsub`` and ``vfwmul`` in .vv and .vf form, the .wv and .wf
       forms, the widening conversions, ``vfwcvtbf16.f.f.v`` and both
       widening reductions) and ``vfwcvt.f.x.v`` and ``vfwcvt.f.xu.v`` at
       e8, at LMUL 1, 2 and 4, with the narrow source in the top half of
       the destination group. The .vv forms place vs2, vs1 or both there,
       and the .wv forms place vs1 there with vs2 on another wide group,
       or take vs2 = vd. The reductions write a vd inside vs2. Every
       narrowing conversion from mf4 or mf2 to m4 then writes the lowest
       register of vs2. Each case runs masked and unmasked, with vl from 1
       to VLMAX, at times with vstart above 0, under a random frm and on
       special and random values. Half of the cases are offered back to
       back with the moves that write their sources.
       Then 27 reserved overlaps follow: a
       narrow source in the low half, a source EMUL below 1, any overlap
       of a widening multiply-add, vs1 inside a wide vs2 and a narrow vd
       above the lowest source register. About half of them have vstart
       set, each is followed by reads of vstart, vl and vtype, and v0 to
       v15 are stored at the end
     - every legal case executes and matches the model, the destination
       reading its old source values where they overlap; every reserved
       case raises illegal instruction with vstart, vl, vtype and the
       registers unchanged. These results are checked against the model
       only
   * - ``half_div_gather``
     - ``vfdiv.vv``, ``vfdiv.vf``, ``vfrdiv.vf`` and ``vfsqrt.v`` at e16
       and e32, then ``vfncvt.f.f.w``, ``vfncvt.rod.f.f.w``,
       ``vfncvt.x.f.w`` and ``vfncvtbf16.f.f.w`` at e16 and the six
       conversions at e8, each in twelve trials from mf2 to m4 (m2 for
       the conversions): vstart inside the first or second micro-op of an
       EG, vl ending inside an EG or on a micro-op boundary, v0 clearing
       the first four elements of every EG, clearing everything, or
       clearing and setting whole groups of four elements at random,
       vstart equal to vl, and frm stepping through 0 to 4
     - every active element matches the model with its flags; prestart,
       tail and masked-off elements keep their old values, and a micro-op
       or EG with no active element writes nothing new. These results are
       checked against the model only

Bit-manipulation cases
----------------------

The Zvbb instructions run in the integer pipe, and every result is checked
against the model like that of any other integer instruction. The directed
tests below aim at the decode cells that Zvbb shares with RVV 1.0, the
register checks, the overlap that ``vwsll`` allows, amounts at and past
SEW, and the rate and chaining figures of the architecture. Each directed
step states whether it must execute or trap, and the test fails when the
model or the design disagrees.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Expected outcome
   * - ``zvbb_decode``
     - every single-width form at e8 to e64 m1, masked at random,
       ``vror.vi`` with immediates 0, 7, 31, 32, 33, 40, 47 and 63, and the
       three ``vwsll`` forms up to e32; then at e32 m1 every RVV 1.0
       instruction on funct6 000001, 010010, 010100 and 110101
       (``vredand.vs``, ``vfredusum.vs``, ``vsbc.vvm``, ``vsbc.vxm``,
       ``vzext`` and ``vsext`` vf2 and vf4, vf8 at e64, the six
       single-width ``vfcvt`` forms, ``vfwcvt.f.f.v``, ``vfncvt.f.f.w``,
       ``vmsbf.m``, ``vmsof.m``, ``vmsif.m``, ``viota.m``, ``vid.v``,
       ``vwadd.wv`` and ``vwadd.wx``), each followed by a new instruction
       of the same funct6 that reads its result, and the cells nearby that
       stay reserved (OPIVI, OPMVX and OPFVF 000001, VXUNARY0 vs1 00000,
       00001, 01011, 01111, 10000 and 11111, OPIVI and OPMVX 010010, OPFVV
       010100, OPMVV and OPFVV 010101, OPFVV and OPFVF 110101); then
       ``vror.vi v4, v8, 40`` at e64 and every immediate from 0 to 63 at
       every SEW and m2
     - every RVV 1.0 instruction keeps its meaning, every reserved cell
       raises illegal instruction, and ``vror.vi`` rotates by its six-bit
       immediate modulo SEW
   * - ``zvbb_illegal``
     - ``vclz.v v0, v8, v0.t`` at e8 m1 with vl 32 and ``vclz.v v3, v8`` at
       e8 m2, each from vstart 3 and followed by reads of vstart, vl and
       vtype, then their legal twins; v0 read as vs2 or vs1 under v0.t;
       every single-width form with vd = v0 under a mask, with vd, vs2 or
       vs1 misaligned at m2 (from vstart 1) and vd misaligned at m8;
       ``vwsll`` at e64, at m8, with vd misaligned, on v0 under a mask,
       with a source on the low half of vd or misaligned, and with a source
       overlapping vd at mf2
     - illegal instruction with vstart, vl, vtype and the registers
       unchanged, and each legal twin executes
   * - ``zvbb_vwsll``
     - the three ``vwsll`` forms at e8 to e32 from mf8 to m4, with vs2 and
       then vs1 on the highest LMUL registers of vd where LMUL is 1 or
       more, at VLMAX and short of it, masked and unmasked, once from
       vstart above 0, with amounts from 0 to 2 x SEW - 1; then a
       ``vcpop.v`` of a result at its own width and a store of it
     - the model's results, every source element read before the
       destination overwrites it
   * - ``zvbb_values``
     - at every SEW, the data 0, 1, all ones, the sign bit alone, 0x80,
       0x0123456789ABCDEF, 0x55.. and the lowest bit of the top byte
       against the amounts 0, 1, SEW - 1, SEW, SEW + 1, 2 x SEW - 1,
       2 x SEW and all ones, through every form (each amount in x[rs1] and
       in the immediate where it fits), masked and unmasked, then the
       counts from vstart 2, masked from vstart 1 and at vl 0
     - SEW for ``vclz.v`` and ``vctz.v`` of zero, rotates by the low
       log2(SEW) bits of the amount and ``vwsll`` by the low log2(2 x SEW)
       bits
   * - ``zvbb_chain``
     - ``vle64.v v8`` and a chained ``vcpop.v v16, v8`` at e64 m8 with vl
       32, three times from a quiet unit with the fixed memory, then the
       same with ``vclz.v``, ``vctz.v``, ``vror.vi`` (by 40) and
       ``vandn.vv`` once each
     - each chained instruction writes its first EG at most 4 cycles after
       the load's first EG write
   * - ``zvbb_rate``
     - every single-width form at m8 and VLMAX at e8 to e64, and the three
       ``vwsll`` forms at m4 and e8 to e32, each from a quiet unit with its
       operands in registers (vd v16, vs2 v8, vs1 v24 or v12) and the fixed
       memory; the test prints the EGs and elements per cycle
     - 16 destination EG writes each, one per cycle from the first to the
       last
   * - ``random_zvbb``
     - generated programs of 700 steps, most of them Zvbb instructions at
       SEW 8 to 64 and LMUL 1/8 to 8, masked and unmasked, vl from 0 to
       VLMAX and now and then from vstart above 0, with amounts below, at
       and past SEW, ``vwsll`` sources now and then on the high half of vd,
       among unit-stride loads, stores and ``vadd.vv`` on the same
       registers
     - the model's results, and every step executes

AES cases
---------

The Zvkned instructions run in the integer pipe, and every result is checked
against the model. The model computes the S-box from the multiplicative
inverse in GF(2^8) and the affine map of FIPS 197, Advanced Encryption
Standard, section 5.1.1, and the inverse S-box from the inverse map and the
same inverse. Its self-test (``make model-test``) runs the two examples of the
interface specification, the key expansions of FIPS 197, appendices A.1 and
A.3, and whole encryptions and decryptions of the vectors of appendices C.1
and C.3, and it drives every illegal setting and reserved OP-VE encoding.
The model also matches Spike on the golden programs ``sweep_aes_all`` and
``mix_aes_3101`` (``dv/golden/run.py --model``). Each directed step below
states whether it must execute or trap.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Expected outcome
   * - ``zvkned_fips``
     - the key expansions of FIPS 197, appendices A.1 and A.3, by
       ``vaeskf1.vi`` and ``vaeskf2.vi`` at m1; then for AES-128 and
       AES-256, 16 blocks at e32 m8 (the plaintext of appendix C.1 in
       group 0, blocks of the memory fill in the others) encrypted with
       ``vaesz.vs``, ``vaesem.vs`` and ``vaesef.vs``, decrypted with
       ``vaesdm.vv`` and ``vaesdf.vv`` against keys copied into every group,
       encrypted with ``vaesem.vv`` and ``vaesef.vv`` while the key schedule
       runs at m8 beside them, and decrypted with the .vs forms, each result
       stored
     - the last round keys, ciphertexts and plaintexts typed into the test
       from appendices A.1, A.3, C.1 and C.3, found at their store addresses,
       and the model's results for every block
   * - ``zvkned_decode``
     - every form at e32 and LMUL 1/2 to 8, every vl from 0 to VLMAX in steps
       of 4, a random vstart in steps of 4 up to vl, random registers (vd =
       vs2 now and then in the .vv forms and the key schedule, the .vs key
       anywhere outside vd), states and keys reloaded from memory; every round
       number from 0 to 31 of both key schedules at m1 and m4
     - the model's results, and every step executes
   * - ``zvkned_illegal``
     - vill from reset and from a reserved vtype, SEW 8, 16 and 64, e32 at
       LMUL 1/4 and 1/8 and LMUL 1/4 and 1/8 at e16 and e8, vl 6, vstart
       2, vm = 0 for every form, vd v3 at m2, vs2 misaligned in a .vv form
       and in both key schedules at m2 and m4, a .vs key on vd at mf2 and
       m1 and inside vd at m2 and m8, every other funct3, a selection of
       other funct6 values and other codes of funct6 101000 and 101001,
       each followed by reads of vstart, vl and vtype; then legal twins
     - illegal instruction with vstart, vl, vtype and the registers
       unchanged, and each legal twin executes
   * - ``zvkned_kill``
     - three AES instructions at m8 back to back, then an instruction that
       traps (a .vs key inside vd, a reserved code, or a load at 2^40) and
       four AES instructions and a ``vadd.vv`` behind it, 24 times
     - the older instructions finish, the younger ones are flushed by the
       kill and rerun, and every result matches the model. Every kill must
       come while an AES instruction still has register-file writes due
   * - ``zvkned_reset``
     - four resets, each followed by a dispatch in the first cycle, in 150
       bursts of three AES instructions at LMUL 1/2 to 8 with stores and
       reloads between them
     - the model's results across every reset

The cover points ``vaesef_vv`` to ``vaeskf2_vi`` count each form that
executed with a non-empty body, and four more count in-range and
out-of-range round numbers of each key schedule (1 to 10 and 2 to 14 are in
range). The points ``path_direct_rounding`` to ``path_aes_divider`` count
each change of result path between consecutive integer-pipe instructions
with a non-empty body, for the 20 ordered pairs of the direct, rounding,
multiplier, divider and AES paths. ``zvkned_pairs`` is written to hit them.

The AES rounds share the integer pipe's write register with the direct,
rounding, multiplier and divider paths. ``zvkned_pairs`` runs every ordered
pair of these paths at e32, m8 and m1, each pair from a quiet unit with the
second instruction offered in the cycle after the first, in four relations:
independent, reading the result, the same vd, and overwriting a source (a
held .vs key included). It then runs the paths back to back in an order
that holds every pair. The model checks each write, and the pipe's checker
asserts at most one result per cycle into the write register. The test also
requires that work behind a divide writes after the divide's last EG, and
that a dependent instruction writes after its producer's first EG.
``zvkned_chain`` chains ``vaesz.vs`` (three trials), ``vaesem.vs`` and
``vaesdm.vv`` at m8 behind ``vle32.v`` in the fixed memory and prints the
figures. It requires each round to write after the load's first EG and to
finish within 100 cycles. ``zvkned_rate`` requires one EG per cycle for
every form at m8 with its operands in registers, also with vd = vs2.
``random_zvkned`` mixes the AES forms with loads, stores and integer work at
e32, changes vl now and then (no AES while vl is not a multiple of 4) and
writes vstart as a multiple of 4 before AES. The golden comparison sweeps
every form against Spike, a short sweep in CI and, in the full set, every
vl and round number and eight mixed programs. Spike traps Zvkned at vstart
above 0, so restarts from vstart are checked against the model only.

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
   * - ``bank_contention``
     - ``vfwmacc.vv`` from binary16 and binary32 at every legal LMUL, twice
       back to back on one vd, with one-register operands on both bank
       parities, vl from 1 to VLMAX, masked and unmasked, beside
       ``vwmacc.vv``, ``vadd.vv``, gathers, slides, integer and FP
       reductions, loads and stores on the same registers, with the random
       and the fixed memory
     - model results, every step executes, and no pipe waits until the
       watchdog expires
   * - ``pipe_rate``
     - integer, multiply, FP single-width and widening, permute and memory
       instructions at LMUL 4 and 8, each from an idle unit with the fixed
       memory and with every vector operand group starting in bank 0; the
       test prints the elements per cycle from dispatch and from the first
       to the last write
     - one destination EG per cycle from the first write to the last (the
       first EG left out) for ``vadd.vv``, ``vmul.vv``, ``vmacc``,
       ``vwmul.vv``, ``vwmacc``, ``vid.v``, ``viota.m`` and the FP
       single-width and widening arithmetic, one element per cycle for
       ``vcompress.vm``
   * - ``gather_rate``
     - the program of ``pipe_rate``
     - the figures of ``pipe_rate``, and one element per cycle for
       ``vrgather.vv``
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

Datapath and bus edge cases
---------------------------

The tests below aim at values and timings that the generated programs reach
only by chance: operands at the edges of each field, reductions whose
inactive elements must not change the result, FMA addends at every
alignment distance, and AXI request channels whose ready stays low for long
stretches or flips every cycle. Every result still comes from the model.

Masks are written into v0 under the type of the instruction that uses them,
in six shapes: empty, one bit set (often the last body element), every
eighth element, all but every eighth, full and random from memory.

The memory's ready patterns are set per request channel with
``--ready-ar``, ``--ready-aw``, ``--ready-w`` or ``--ready`` for all three
(``dv/tb/README.rst``). A stall holds ready low for 8 to 40 cycles and
then high for 1 to 3, and a toggle flips it every cycle. W ready is still
low while no accepted AW has data to take.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Expected outcome
   * - ``reduce_sweep``
     - every integer reduction and both widening sums at SEW 8 to 64 and
       every legal LMUL, every mask shape at LMUL 1 and 8 and one in turn
       elsewhere, vl of 0, 1, VLMAX / 2 + 1, VLMAX - 1, VLMAX and random;
       every other reduction has its source and vs1[0] filled with the
       value that a wrong neutral element would change (all ones for
       ``vredand`` and ``vredminu``, the most positive value for
       ``vredmin``, the most negative for ``vredmax``, zero for
       ``vredmaxu``), with ``vmv.s.x`` of vs1 right before it; others take
       vs1 from the previous reduction back to back, and most are followed
       at once by ``vmv.x.s`` of the result
     - the model's scalar result, and no write at vl = 0
   * - ``fp_reduce_masks``
     - the same sweep for the four FP reductions at e32 and e64 and the two
       widening ones at e32, with -0, infinities, the largest finite
       values, NaNs and subnormals as edge values, ``vfmv.s.f`` right
       before and ``vfmv.f.s`` right after, frm 0 to 4 in turn
     - the model's result and flags; a masked-off element never changes
       the sign of a zero sum
   * - ``mul_carry``
     - at SEW 8 to 64 and LMUL 4, operands from all ones, the most negative
       and most positive values, 0x55.., 0xAA.., 0x8080.., 0x0101.. and 1,
       paired by element, through ``vmul``, ``vmulh``, ``vmulhu``,
       ``vmulhsu`` (.vv and .vx with every pattern), the four multiply-adds,
       the widening products and multiply-adds, and ``vsmul`` under each
       vxrm, masked now and then, then the products at LMUL 1/2 with an
       odd vl
     - the model's results and vxsat
   * - ``divide_sweep``
     - ``vdivu``, ``vdiv``, ``vremu`` and ``vrem`` at SEW 8 to 64 and LMUL 1
       with dividends and divisors paired by element (zero, -1, 1, the most
       negative and most positive values), .vx by 0, -1 and the most
       negative value, a masked divide of the previous result in place
       and back to back, and random operands at LMUL 1/2 with an odd vl
     - the special results of RVV 1.0 for a zero divisor and for overflow,
       and the model's results elsewhere
   * - ``fma_align``
     - binary32 and binary64 factors with random significands and the
       addend's exponent stepping by 1, 2, 4, 8 or 16 per element, so that
       it lies from 120 above the product's exponent to 128 below it at
       binary32 and from 320 above to 320 below at binary64, beyond the
       alignment limit on both sides, and both binary32 halves of a lane
       differ;
       products near and below the subnormal range and near overflow; every
       multiply-add form, ``vfmacc`` under all five rounding modes, a .vf
       form, ``vfadd`` and ``vfsub`` on the same operands, the widening
       forms, and the exact error of a product (``vfmul`` then ``vfmsac``),
       which cancels to zero for a power-of-two factor, also under RDN
     - the model's results and flags, with the sign of an exact zero of
       the rounding mode
   * - ``mask_merge``
     - at every SEW and LMUL, with ta and ma set in turn: a masked
       ``vadd``, ``vmerge``, ``vadc`` and ``vmadc`` each dispatched right
       behind the compare that writes v0, then masked ``vsub``, ``vmul``
       and, up to 32 elements, ``vdiv``, now and then from a vstart above 0
     - masked-off and tail elements undisturbed, each op using the v0 that
       the compare before it wrote
   * - ``bus_traffic``
     - six rounds at random SEW and LMUL 1 to 8: a load right behind an
       older overlapping store, a store right behind an older load of its
       line, strided, indexed and segment stores each read back at once,
       and a reserved encoding dispatched right behind a unit-stride and a
       whole-register store, with younger accesses behind it; half of all
       cycles carry a query. It runs with a stall on AW, on W and on AR
       alone (``bus_stall_aw``, ``bus_stall_w``, ``bus_stall_ar``), with a
       toggle on all three against random and fixed memory
       (``bus_toggle``, ``bus_toggle_fixed``), and as ``bus_traffic_errors``
       with 10 % bus errors at any beat of a burst, under a stall and a
       toggle. ``bus_stall_reset`` runs it under a stall on all three
       channels with three resets in mid-traffic, each followed by a
       dispatch in the first cycle
     - the model's registers and memory, a query hit for every line still
       due, one report per error, and at least three of the six kills come
       while bus traffic is outstanding (without resets)
   * - ``page_cross_query``
     - translated unit-stride accesses across two 4 KB boundaries, a 2 MB
       and a 1 GB boundary at EEW 8 to 64, each store followed at once by a
       load, a load of another boundary and a load of the first again;
       segments of 2, 3, 4 and 8 fields with one straddling the boundary;
       a stride that crosses it and a two-element stride from one boundary
       to another; then a byte on each of seven 4 KB pages; then one address
       stored untranslated, loaded translated and loaded untranslated again,
       back to back; then a user page loaded with SUM set and at once with
       SUM clear, and a read-only page loaded and at once stored. Half of
       all cycles carry a query
     - the model's registers and memory, a query hit for every line still
       due, and a page fault for the user page without SUM and for the
       store to the read-only page

Registers read at two EEWs
--------------------------

An instruction that reads one register at two EEWs must raise illegal
instruction with no state change, as the interface specification lists
under illegal instructions. The top-level test ``eew_illegal`` dispatches
the cases below, and the model's self-test most of them. Each illegal case
would be legal but for this rule, and each class has legal neighbours that
read a register twice at one EEW or overlap a destination as RVV 1.0
allows. Each step of ``eew_illegal`` states its verdict, and the test fails
when the model or the design disagrees with it. The trap must keep vl, vtype and vstart (``vstart`` 3
is kept through two such traps and cleared by the next legal instruction),
write no register and touch no memory. The cases run once with CSR reads
between them and once back to back behind their vset.

.. list-table::
   :header-rows: 1

   * - Class
     - Illegal
     - Legal neighbours
   * - integer, carry, merge and compare (e32 m1 and m2)
     - ``vadd.vv v1, v0, v2, v0.t``, ``vadd.vv v1, v2, v0, v0.t``,
       ``vadd.vx``, ``vsll.vi`` and ``vmseq.vv`` with vs2 = v0 under
       v0.t, ``vadd.vv v2, v0, v4, v0.t`` at m2, ``vadc.vvm v1, v0, v2,
       v0``, ``vmadc.vvm v1, v2, v0, v0``, ``vmsbc.vxm v1, v0, x11, v0``,
       ``vmerge.vvm v1, v0, v2, v0``, ``vzext.vf2 v2, v0, v0.t``
     - ``vadd.vv v1, v0, v2`` unmasked, ``vadd.vv v1, v2, v2, v0.t``,
       ``vadc.vim v1, v2, 5, v0``, ``vmadc.vv v1, v0, v2``,
       ``vmv.v.v v1, v0``, ``vmseq.vv v0, v2, v3, v0.t``,
       ``vmseq.vv v2, v2, v4`` at m2, ``vzext.vf2 v2, v3, v0.t``
   * - widening, narrowing and multiply-add (e16 m1, e32 m1, e8 m2)
     - ``vwadd.wv v4, v4, v5``, ``vwadd.wv v4, v6, v7``,
       ``vwsub.wx v4, v0, x11, v0.t``, ``vwmacc.vv`` with vs1 or vs2 = v5
       inside vd v4 to v5, ``vwmacc.vx`` and ``vwmaccus.vx v4, x11, v5``,
       ``vnsrl.wv v4, v4, v5``, ``vnclip.wv v8, v4, v5``,
       ``vnsrl.wi v2, v0, 1, v0.t``, ``vnclipu.wv v8, v4, v6`` at e8 m2,
       ``vmacc.vv v2, v0, v3, v0.t``, ``vmadd.vx v2, x11, v0, v0.t``
     - ``vwadd.wv v4, v4, v6``, ``vwadd.vv v4, v5, v6``,
       ``vwadd.vv v4, v6, v6``, ``vwmacc.vv v4, v7, v6``,
       ``vwmaccus.vx v4, x11, v6``, ``vnsrl.wv v4, v4, v6``,
       ``vmacc.vv v2, v2, v3``
   * - fixed point (e32 m1)
     - ``vsmul.vv v1, v0, v2, v0.t``, ``vssrl.vi v1, v0, 1, v0.t``
     - ``vaadd.vv v1, v2, v2, v0.t``
   * - floating point and conversions (e32 m1, e64 m1)
     - ``vfadd.vv`` and ``vfadd.vf`` with vs2 = v0 under v0.t,
       ``vfmacc.vv v2, v0, v3, v0.t``, ``vfwadd.wv v4, v4, v5``,
       ``vfwmacc.vv v4, v5, v6``, ``vfwmacc.vf v4, f1, v5``,
       ``vfmerge.vfm v1, v0, f1, v0``, ``vmfeq.vf v1, v0, f1, v0.t``,
       ``vfwcvt.f.f.v v4, v0, v0.t``, ``vfncvt.x.f.w v2, v0, v0.t``,
       ``vfrsqrt7.v v1, v0, v0.t``
     - ``vfadd.vv v1, v2, v3, v0.t``, ``vfmacc.vv v2, v2, v3``,
       ``vfwadd.wv v4, v4, v6``, ``vfwmacc.vv v4, v7, v6``,
       ``vfmerge.vfm v1, v2, f1, v0``, ``vfncvt.f.f.w v4, v2, v0.t``
   * - reductions (e32 m4)
     - ``vredsum.vs v1, v4, v0, v0.t``, ``vredsum.vs v1, v0, v8, v0.t``,
       ``vwredsum.vs v1, v4, v5``, ``vwredsumu.vs v1, v4, v7``,
       ``vfwredusum.vs v1, v4, v6``, ``vfredosum.vs v1, v4, v0, v0.t``
     - ``vredsum.vs v1, v4, v5``, ``vwredsum.vs v1, v4, v8``,
       ``vfwredosum.vs v1, v4, v8``, ``vfredosum.vs v1, v4, v7``
   * - permutes
     - ``vrgatherei16.vv v8, v4, v4`` at e8 m1, ``vrgatherei16.vv v8, v4,
       v5`` at e32 m2, ``vrgatherei16.vv v8, v4, v7`` at e64 m4,
       ``vrgather.vv`` and ``vrgather.vi`` with vs2 = v0 under v0.t,
       ``vcompress.vm v8, v4, v5`` at m2, ``vslideup.vx``,
       ``vslide1down.vx`` and ``vfslide1up.vf`` with vs2 = v0 under v0.t
     - ``vrgatherei16.vv v8, v4, v4`` at e16, ``vrgatherei16.vv v8, v4,
       v6`` at e32 m2, ``vrgather.vv v8, v4, v4``, ``vcompress.vm v8, v4,
       v6`` at m2, ``vslidedown.vi v8, v4, 2, v0.t``
   * - mask instructions (EEW 1 only)
     - none
     - ``vmand.mm v1, v2, v2``, ``vcpop.m``, ``vfirst.m``, ``viota.m`` and
       ``vmsbf.m`` with vs2 = v0 under v0.t
   * - loads and stores (e32 m1 and m2)
     - ``vse32.v``, ``vse8.v`` and ``vsseg2e32.v`` from v0 under v0.t,
       ``vsse16.v`` and ``vssseg3e32.v`` from v0 under v0.t,
       ``vluxei32.v`` and ``vloxei16.v`` with index v0 under v0.t,
       ``vsuxei8.v v8, (a), v8``, ``vsuxei16.v v8, (a), v9`` at m2,
       ``vsoxei64.v v8, (a), v8`` at m2, ``vsuxseg2ei8.v v8, (a), v9``
     - ``vse32.v v0`` unmasked, ``vse32.v v2, v0.t``,
       ``vsseg2e32.v v2, v0.t``, ``vle32.v v8, v0.t``,
       ``vluxei16.v v8, (a), v4, v0.t``, ``vsuxei32.v v8, (a), v8``,
       ``vsuxseg2ei32.v v8, (a), v9``

``random_eew`` runs the generated arithmetic, access and FP programs without
moving any source, so that the rule also meets random types, chained
neighbours and traps in flight. Every other generated program, and every
program of the golden comparison, keeps each source register at one EEW,
because the ISA simulator executes these encodings.

Misaligned elements
-------------------

Since release 1.4 a misaligned element is accessed, so ``misaligned`` and
the misaligned load of ``half_mixed`` now check the access, and
``half_mixed`` takes its trap on a load that crosses 2^40. The ``misal_``
tests cover the pieces that an element leaves at a line end (1 to 7 bytes
at e32 and e64 in every addressing mode), aligned loads whose bursts must
stay those of earlier releases, straddles of a line and a page with a page
fault or an access fault on either page, fault-only-first trims at element
37, eight-field segments resumed from vstart, overlapping misaligned
stores, queries against the lines of a split store, and kills and resets
with chunk reads in flight. A test holds the outcome of each trapping step
to the cause, tval and vstart of the specification (tval is the element's
or segment's own address for a fault on its first page, and the first byte
of the second page for a fault there) by a replay of its own, so that these
cases do not rest on the model alone.

The golden programs add a misaligned class: ``sweep_misaligned`` in the CI
set and ``sweep_misaligned_all`` and ``mix_misaligned_3201`` to
``mix_misaligned_3208`` in the full set, over every addressing mode at EEW
16 to 64, every index EEW, nf 2 to 8, every SEW and LMUL setting, vl from 0
to VLMAX, masked and unmasked, with misaligned bases, odd, negative and zero
strides and odd index offsets. The ISA simulator performs these accesses
only with ``zicclsm`` in its ISA string, which the golden run passes. It
cannot check a page straddle, its faults or its restart on bare metal, so
those rest on the directed tests and the model. ``random_misal_1`` and
``random_misal_2`` are generated streams of the same kind, untranslated and
translated with faulting page pairs, and ``misal_rate`` measures the rates
of design-review rows 25 and 26.

The cases below hold the query port, kills, the rate bound and page
straddles to requirements that the tests above meet only by chance.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Expected outcome
   * - ``misal_query``
     - 48 single e32 or e64 elements stored across a line and 8 across a
       page into another frame, with queries in half of all cycles and,
       while a store has no B response, queries aimed at the line that its
       split element reaches in half of the cycles
     - a hit for every query of a busy line, and at least one aimed query
       for each of the 56 second lines
   * - ``misal_kill``
     - misaligned strided loads with four chunks for most elements, a
       reserved encoding or a straddle access fault behind them and
       misaligned work behind that, ten kills in all
     - at every kill a chunk read of a misaligned access is outstanding on
       the bus, and every result matches the model
   * - ``misal_retry``
     - a straddling element of a unit-stride, strided, indexed or segment
       load or store at e32 or e64 whose second page takes a page fault or
       an access fault; the page is then mapped under the same ASID and
       ``sfence.vma`` is issued before the access is offered again
     - the trap of the specification (tval the first byte of the second
       page, vstart the element), then completion of the retry from vstart
       with the model's results
   * - ``misal_rate_offsets``
     - ``vle32.v`` and ``vse32.v`` at m8 (vl 64) from a line start and from
       the line start plus 3, 7, 15 and 63, each pair from a quiet unit on
       a page that the misaligned access does not leave, fixed memory
     - the last EG write or last B at most 12 cycles after the aligned
       access at every offset (``misal_rate`` covers plus 1)
   * - ``random_straddle``
     - the translated stream of ``random_misal_2`` with each base placed so
       that one field of an early element crosses a page boundary, with
       the random and the fixed memory
     - at least 200 fields across a 4 KB page in the model's outcomes of
       the run, and every result matches the model

Stride prefetcher
-----------------

The prefetcher has no architectural effect, so the model gains only the
``kdypf`` CSR (reset value, legalization, every access form, flush on every
write) and a predictor of its own that is written from the specification:
the four-entry table, the targets and the three filters. The model feeds the
predictor in program order with every load that clears translation, and it
empties the table on every ``kdypf`` write and sfence.vma. The model's
self-test checks both by hand-worked cases. In every test the harness holds
each read with ARUSER set to the prefetch rules of ``dv/tb/README.rst``: its
shape, a candidate of the predictor in queue order, a page that the training
context may read, the region and EN of the ``kdypf`` value in force, no read
of a flushed candidate, the ID 15 rule and the error report with its flag.
It also fails a prefetch read that only the candidates of loads dispatched
before a cycle in which ``idle_o`` was high can explain, because every stage
must have been empty then.
The random memory enables the prefetcher over all of memory at a distance
from the seed, and generated programs add short fixed-stride loops, so
prefetch reads and their dropped beats mix with the demand traffic of every
random test while the architectural results are checked as before.

Each prefetcher test works out, from the program and the Stride prefetcher
section of the specification, the lines that every training load must put
on AR. It runs its own copy of the four-entry table, applies the checks
(translation, the permissions of the training context, the canonical form,
2^40 and the region) with the pages that it has walked, and compares the
result with the prefetch reads that the harness logged. A load is followed
by enough idle cycles for its lines to reach AR, so a load that generates
at most eight lines must have all of them read, in order, before the next
load is dispatched. A load that generates more may lose some to the full
queue, and its reads must then be an ordered part of its lines. The tests
also hold the model's predictor to their own lines, so that the harness's
bus checks do not rest on the model alone.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Expected outcome
   * - ``prefetch_lines``
     - strip-mined loops of six runs at each distance from 1 to 4:
       ``vle32.v`` at m4, a masked ``vle32.v`` with a negative stride, a
       ``vle16.v`` from a misaligned base, ``vlseg3e16.v``, ``vl2re32.v``
       and ``vlm.v``
     - no line for the first two runs, the lines of footprints 1 to D
       on the third and of footprint D after it, less those in the load's
       own footprint, in the footprint before and in the previous target
   * - ``prefetch_table``
     - a stride change, a zero stride, strides of 32,768 and 32,704, five
       static loads in turn and then four, strided, indexed, zero-stride
       and store accesses between runs of a confident load, a row walk
       whose vl changes every row, and ``vle32ff.v`` trimmed to 32
       elements by a page fault
     - confidence cleared and rebuilt as specified, nothing from the five
       loads, the confident load still steady after the other accesses,
       footprints of the trimmed length
   * - ``prefetch_checks``
     - translated targets on a page never walked, a user page from S
       without and with SUM, an execute-only page without and with MXR, a
       page with A clear, non-canonical addresses whose low bits name a
       walked page, the region's top and bottom edges with BASE bits below
       SIZE written as ones, a target outside the region, and the
       prefetcher disabled and enabled again
     - the dropped lines never read, no walk of the page never walked,
       every other line read
   * - ``prefetch_mprv``
     - ``kdypf`` written and read with the data privilege at S and at U,
       CSRRWI leaving SIZE 0, CSRRS leaving SIZE 44, CSRRSI with uimm 0 and
       CSRRC of EN (design review row 30)
     - every access legal, the old value as its result, and the lines of
       the value as it reads back, with ARPROT from the training privilege
   * - ``prefetch_errors``
     - every read answered with SLVERR or DECERR, prefetch beats included
       (design review row 31)
     - both kinds on prefetch beats, a report at the line address with
       the prefetch flag for each failed beat, the first later demand read
       of each failed line reported at its own burst address without the
       flag, and registers, vl and vstart as the model has them
   * - ``prefetch_flush``
     - a ``kdypf`` write of the same value, of 0, and sfence.vma with
       16 prefetches held outstanding by a slow window and 1, 2, 3, 4 or 8
       lines behind them, which fill the register, then the lookup, then
       the queue (design review row 28)
     - 16 outstanding at the flush, the lines behind them never read, no
       prefetch read after the flush was answered, ``idle_o`` low until
       the last held beat and high within 40 cycles of it, and no read of
       a flushed line after ``idle_o`` rose
   * - ``prefetch_flush_generation``
     - the same three flushes right behind a masked ``vle8.v`` with one
       active byte and a 256-byte footprint, and behind a ``vlm.v``, each
       answering its one read at once while its lines are generated
       (design review row 28)
     - no prefetch read after the flush was answered, and at least one
       flush that drops lines of a ``vlm.v`` with eight lines, which no
       full queue can explain. Whether generation was still running
       (fewer cycles since the training load than lines) is printed
   * - ``prefetch_slot15``
     - 16 prefetches held outstanding with indexed and unit-stride reads
       behind them, then indexed reads that fill all 16 slots while a
       trained load's lines wait
     - at most 16 outstanding, demand reads on IDs 0 to 14 and finished
       before the first prefetch beat, ID 15 used only while no prefetch
       is outstanding, and no prefetch read while ID 15 holds a demand read
   * - ``prefetch_kill``
     - an illegal instruction right behind a steady load with prefetches
       outstanding, three times
     - every line of the loop read in order, also after the kill, so the
       kill dropped no line and no table entry
   * - ``prefetch_reset``
     - three resets in twelve loops whose prefetches wait in a slow
       window, each loop after a ``kdypf`` write and each reset held back
       (up to 3,000 cycles) until a prefetch read is in flight, with a
       dispatch in the first cycle after each reset and a read of
       ``kdypf`` at the end of the prologue that reruns after it
     - a prefetch cut by a reset, ``kdypf`` at 0x60 after every reset,
       prefetch reads before the next reset whenever a later ``kdypf``
       write let a load generate lines, and at least one reset followed
       by such a write. A reset in the last loop leaves EN clear to the
       end, so no read follows it
   * - ``prefetch_rate``
     - a+b=c over 64 strips in the cold-line memory at D = 3, the same
       loop again over its warm lines, at D = 1, 2 and 4 and disabled on
       cold lines, and 64 rows of ``vle8.v`` at m1 with a 1,000-byte pitch
     - cold at D = 3 within 125 % of warm; the other figures, the walk's
       cycles and its share of demand lines prefetched first are printed
   * - ``abc_loop_prefetch``, ``chain_timing_prefetch``,
       ``vluxei32_rate_prefetch``
     - ``abc_loop``, ``chain_timing`` and ``vluxei32_rate`` after a
       ``kdypf`` write of EN, D = 3 and all of memory
     - the targets of those tests, and prefetch reads in the first two

The list also runs ``prefetch_lines`` with AR stalled (``prefetch_lines_stall``),
so that prefetch reads wait for AR ready while ``idle_o`` is watched,
``prefetch_checks`` with toggling AR ready, ``prefetch_kill`` and
``prefetch_reset`` with AR stalled, and ``prefetch_errors`` and
``prefetch_slot15`` on a second seed.

Registered check answers
------------------------

The store unit's data read, the load unit's register write and the address
check's index and v0 reads keep a scoreboard answer that was asked a cycle
ahead. Four top-level tests hold these ports behind a slow producer, each
in both memory modes. Every case starts from a quiet unit and has a memory
window of its own, and the divide's operands are randomized first, so a
stale read returns data that differs from the right data.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``block_store_data``
     - an m8 ``vdiv``, ``vdivu``, ``vrem``, ``vremu`` or ``vfdiv.vv``
       writes the data group of a unit-stride, strided (-EEW, pitched and
       line-sized strides among them), indexed or segment store that
       follows at once, some masked
   * - ``block_index``
     - a ``vdivu.vx`` or ``vremu.vx`` whose divisor leaves the offsets
       unchanged writes the index group of an indexed load or store, at
       every index EEW, ordered and unordered
   * - ``block_load_write``
     - a load writes a group that an older divide still reads (WAR) or
       writes (WAW), in whole or in one half, in all four load forms
   * - ``block_mask``
     - a masked load or store whose v0 comes from a divide and a compare,
       a divide into v0, an FP divide and a compare, a compare held behind
       a divide (EG 0 late), or a divide that starts at vstart 16 (EG 1
       late)

The model checks every result. Each case prints the cycles of the
producer's writes and of the access's bus requests or register-file
writes, counted from the access's dispatch. A test fails when fewer than
half of its cases show the access going ahead and then waiting for a later
EG of its producer, or, for ``block_mask``, being dispatched before its v0
is written. The ports' own waits are not visible to the harness, so they
are inferred from these events. No case restarts from vstart with a
blocked port, because a vstart write issues only once the unit is idle.

Queue slots behind a waiting write
----------------------------------

Each execution pipe holds two queue slots, and a slot stays valid until the
last write of its instruction retires it. These tests hold that write back
while a younger one-EG instruction in the other slot runs to its end, and
then give the pipe one more instruction from an idle unit. Every test ends
with whole-register stores of all 32 registers, so that the final memory
comparison checks them, and requires ``idle_o`` to stay high for 100 cycles
after it rises at the end. The model checks every write.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``slot_slidedown``, ``slot_slideup``, ``slot_gather``
     - ``vl8re8.v v8``, then at e16 mf4 with vl 4 a one-EG
       ``vslidedown.vi``, ``vslideup.vi`` or ``vrgather.vi`` into v10,
       ``vrgather.vi v20`` and ``vadd.vv v24, v10, v20``, offered in
       consecutive cycles with the fixed memory, and a ``vslidedown.vi``
       into v12 once the unit is idle
   * - ``slot_e8m1``
     - the ``slot_slidedown`` program at e8 m1 with vl 8
   * - ``slot_vmand``
     - ``vmand.mm`` into v10 behind an m8 ``vdivu.vx`` that has yet to read
       v10. Behind a load, ``vmand.mm`` waits to read its old destination,
       so the younger gather cannot pass it
   * - ``slot_reorder``
     - four ``vl1re16.v`` into v8 to v11 whose R beats return on four IDs
       in the order v10, v11, v9, v8, then at e16 mf2 with vl 8
       ``vrgather.vv`` into v10 and an independent one into v20, and one
       more gather once the unit is idle
   * - ``slot_int_direct``, ``slot_int_fixp``, ``slot_int_mul``,
       ``slot_int_div``, ``slot_int_aes``
     - every pair of an older ``vadd``, ``vsadd``, ``vaadd``, ``vssrl``,
       ``vnclip``, ``vmul``, ``vsmul`` or ``vdiv`` into v10 behind
       ``vl8re8.v v8`` and a younger instruction of one result path into
       v20 (the direct path, the rounding stage, the multiplier with
       ``vmacc``, the divider, or AES with ``vaesz.vs`` and ``vaesem.vv``
       at e32 mf2), at e16 mf4 with vl 4 and e8 m1 with vl 8, with the
       fixed memory, and the older instruction again into v12 from an idle
       unit
   * - ``slot_fp``
     - the same with ``vfadd`` and ``vfmul`` older and ``vfadd``,
       ``vfmul`` and ``vfmacc`` younger, at e32 mf2 and e64 m1 with vl 1
       and 2
   * - ``slot_int_random``, ``slot_fp_random``
     - 32 integer and 16 FP pairs drawn from the same sets in the random
       memory, whose loads return out of order

A permute test fails when the older instruction's write does not come after
its producer's write, or the younger instruction is offered only after that
write, and ``slot_reorder`` also when its loads do not return in that order
or two loads that pass each other share a read ID. An integer or FP test fails when a pair's older write is not held at
least 8 cycles past its latency alone while the younger instruction is in
the unit, for every pair with the fixed memory and for half of the pairs
with the random memory.

Coverage
--------

``make coverage`` runs the top-level list and the unit testbenches with
line and branch coverage and counts the cover points below. It fails when
the RTL under ``rtl/`` has less than 90% of its lines or of its branches
hit, or when a cover point is missed. ``dv/tb/README.rst`` says how lines
and branches are counted and where the exclusions are kept.

The last run, on the list and seeds of ``dv/tb/tests.txt`` and the eight
unit testbenches, hit 99.7% of the lines (6,234 of 6,251) and took 99.6% of
the branches (3,356 of 3,369), and it hit all 151 cover points
(``make coverage``). Every unit folder is at 94% or more of its lines and
96% or more of its branches. The AES path has the lowest line figure
(101 of 107): the six lines missed are the two ShiftRows index functions,
which run only at elaboration, where they give the wiring of the S-boxes.
The report lists the 13 branches never taken, by file and line: one
each in the integer pipe's source progress (``kdy_alu_srcprog``), the
integer divider, dispatch, the estimate table and the permute pipe's step,
two in the FP divider, three in the multiplier lane's partial-product
select and three in the scoreboard's in-flight table (``kdy_seq_ift``).

Each cover point is one case of the tables above, counted by the harness
(``dv/tb/tb_cover.cpp``) from the instruction, the model's state before it
and the model's outcome. A point counts only when the unit has answered the
instruction as the model did. The rows whose outcome is a measured figure
(``segment_chain``, ``vluxei32_rate``, ``stride_coalesce``,
``div_m8_cycles``, ``div_then_int``, ``permute_rate``), ``fp_chain``,
``fp_estimate``, ``fp16_estimate`` and the generated programs have no
point of their own, because their own test checks them.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
     - Counted on
   * - ``segment_nf8_straddle_fault``
     - ``segment_restart``
     - a unit-stride segment access with nf 8 that takes a page fault on a
       later field of the segment at vstart
   * - ``segment_restart``
     - ``segment_restart``
     - a segment access that starts at vstart above 0 and completes
   * - ``ff_trim``
     - ``ff_element``
     - a fault-only-first load that completes with vl trimmed, not to 0
   * - ``ff_fault_first``
     - ``ff_element``
     - a fault-only-first load that traps with vstart 0
   * - ``stride_x0``
     - ``stride_x0``
     - a strided access with rs2 = x0 that accesses memory
   * - ``stride_zero_register``
     - ``stride_zero_reg``
     - a strided access whose rs2 is another register holding zero
   * - ``stride_negative``
     - ``stride_negative``
     - a strided access with a negative stride
   * - ``index64_sew8``
     - ``index64_sew8``
     - an indexed access with 64-bit indices at SEW 8 that completes
   * - ``index_store_duplicate``
     - ``index_duplicates``
     - an unordered indexed store in which two active elements write the
       same byte
   * - ``ordered_index_segment``
     - ``index_order``
     - an ordered indexed segment access
   * - ``segment_field_fault_unit``, ``segment_field_fault_strided``,
       ``segment_field_fault_indexed``
     - ``segment_field_fault``
     - a segment access of that mode that faults on field 1 or later of
       the segment at vstart
   * - ``index_empty_body``
     - ``index_empty_body``
     - an indexed access with vl = 0 or vstart at or past vl
   * - ``fp_vstart``
     - ``fp_arith``
     - an FP instruction other than a reduction that completes from vstart
       above 0
   * - ``fp_widen_convert_e16``, ``fp_narrow_convert_e16``
     - ``fp_eew``
     - ``vfwcvt.f.xu.v`` or ``vfwcvt.f.x.v``, and a narrowing conversion to
       an integer, at SEW 16
   * - ``fp_reserved_frm``
     - ``fp_frm``
     - an FP instruction under frm 5 to 7 that raises illegal instruction
   * - ``fp_scalar_not_boxed``
     - ``fp_nanbox``
     - an FP instruction with a scalar operand at SEW 32 whose upper half is
       not all ones
   * - ``fp_flag_nv``, ``fp_flag_dz``, ``fp_flag_of``, ``fp_flag_uf``,
       ``fp_flag_nx``
     - ``fp_fflags``
     - a response that carries the flag
   * - ``fp_reduction_vl0``, ``fp_reduction_vstart``
     - ``fp_reduction``
     - an FP reduction at vl = 0 with no write, and one at vstart above 0
       that raises illegal instruction
   * - ``fp_behind_reduction``, ``reduction_behind_fp``
     - ``fp_age``
     - an FP instruction dispatched while an FP reduction waits for its
       response, and the reverse
   * - ``fp16_subnormal``, ``fp16_overflow``, ``fp16_nan``
     - ``random_fp16``
     - an FP instruction that computes binary16 results (arithmetic,
       multiply-add, divide, square root, estimate, min, max, reduction or a
       conversion to binary16) and writes a subnormal or a NaN element, or
       raises OF
   * - ``fp16_scalar_not_boxed``
     - ``random_fp16``
     - an FP instruction with a scalar operand at SEW 16 whose bits 63 to
       16 are not all ones
   * - ``fp_e8_vfwcvt_f_x``, ``fp_e8_vfwcvt_f_xu``, ``fp_e8_vfncvt_x_f``,
       ``fp_e8_vfncvt_xu_f``, ``fp_e8_vfncvt_rtz_x_f``,
       ``fp_e8_vfncvt_rtz_xu_f``
     - ``fp16_sweep``
     - that conversion at SEW 8 writing at least one element
   * - ``fp_bf16_widen``, ``fp_bf16_narrow``
     - ``fp16_sweep``
     - ``vfwcvtbf16.f.f.v`` and ``vfncvtbf16.f.f.w`` writing at least one
       element
   * - ``reset_in_traffic``, ``dispatch_after_reset``
     - ``random_fp_reset``
     - a reset while responses or bus bytes are outstanding, and a dispatch
       taken in the first cycle after a reset
   * - ``vxrm_rnu``, ``vxrm_rne``, ``vxrm_rdn``, ``vxrm_rod``
     - ``vxrm_modes``
     - an averaging add or subtract, ``vsmul``, scaling shift or narrowing
       clip under that vxrm
   * - ``vxsat_set``
     - ``vxsat_sticky``
     - a response with vxsat set
   * - ``vsmul_saturate``
     - ``vsmul_min``
     - a ``vsmul`` response with vxsat set
   * - ``divide_by_zero``, ``divide_overflow``
     - ``divide_corners``
     - a divide or remainder with an active element whose divisor is 0, and
       a signed one with the most negative dividend and a divisor of -1
   * - ``widen_lmul4``
     - ``widen_m4``
     - a widening integer instruction at LMUL 4 that writes its destination
   * - ``narrow_vd_vs2``
     - ``narrow_overlap``
     - a narrowing shift or clip with vd equal to vs2
   * - ``scalar_vl0``
     - ``scalar_vl0``
     - ``vmv.x.s``, ``vcpop.m``, ``vfirst.m`` or ``vfmv.f.s`` answering at
       vl = 0
   * - ``gather_past_vlmax``
     - ``gather_past_vlmax``
     - a gather with an active index at or past VLMAX
   * - ``slideup_past_vl``
     - ``slideup_past_vl``
     - ``vslideup.vx`` with an offset at or past vl
   * - ``compress_zero_mask``
     - ``compress_zero_mask``
     - ``vcompress.vm`` with no mask bit set below vl
   * - ``overwrite_gather_source``, ``overwrite_slide_source``,
       ``overwrite_reduction_source``
     - ``gather_war``
     - an integer instruction that writes a source register of an older
       gather, slide or reduction still waiting for its response
   * - ``widen_lmul8_illegal``
     - ``arith_illegal``
     - a widening integer instruction at LMUL 8 that raises illegal
       instruction
   * - ``vandn_e8`` to ``vandn_e64``, and likewise ``vbrev``,
       ``vbrev8``, ``vrev8``, ``vclz``, ``vctz``, ``vcpop``, ``vrol`` and
       ``vror``; ``vwsll_e8`` to ``vwsll_e32``
     - ``zvbb_values``
     - that instruction at that SEW, in any form, completing with at least
       one body element
   * - ``rotate_at_sew``, ``rotate_above_sew``
     - ``zvbb_values``
     - a ``vrol`` or ``vror`` with an active element whose amount (element
       of vs1, x[rs1] or immediate) equals SEW, or is above it
   * - ``vror_vi_high``
     - ``zvbb_decode``
     - ``vror.vi`` with an immediate of 32 or more and an active element
   * - ``vwsll_past_sew``
     - ``zvbb_values``
     - a ``vwsll`` whose amount on an active element is SEW or more
   * - ``vclz_zero``, ``vctz_zero``, ``vcpop_zero``
     - ``zvbb_values``
     - that count over an active element that is zero
   * - ``misal_chunk_1``, ``misal_chunk_2``, ``misal_chunk_4``,
       ``misal_chunk_8``
     - ``misal_pieces``
     - a read transfer of that size which carries parts of two fields, or
       only part of one field, of one access (seen at the AR handshake)
   * - ``misal_line_straddle``
     - ``misal_pieces``
     - an access that completes with a field whose bytes lie in two lines
   * - ``misal_page_straddle``
     - ``misal_straddle``
     - an access that completes with a field whose bytes lie in two
       virtual pages
   * - ``misal_fault_first_page_load``, ``misal_fault_first_page_store``
     - ``misal_straddle``
     - a load or store that traps at an element or segment that crosses a
       page, with tval equal to its address
   * - ``misal_fault_second_page_load``, ``misal_fault_second_page_store``
     - ``misal_straddle``
     - the same with tval equal to the first byte of the second page
   * - ``prefetch_distance_1`` to ``prefetch_distance_4``
     - ``prefetch_lines``
     - a prefetch read of a load that trained at that distance
   * - ``prefetch_negative_stride``
     - ``prefetch_lines``
     - a prefetch read of a load with a negative stride
   * - ``prefetch_filtered``
     - ``prefetch_lines``
     - a prefetch read of a load that left out lines already covered
   * - ``prefetch_error``
     - ``prefetch_errors``
     - an SLVERR or DECERR on a prefetch beat
   * - ``prefetch_flush_csr``, ``prefetch_flush_sfence``
     - ``prefetch_flush``
     - a ``kdypf`` write or sfence.vma with a prefetch outstanding at
       some cycle from its dispatch to its response
   * - ``prefetch_demand_not_slot15``
     - ``prefetch_slot15``
     - demand reads on every ID from 0 to 14 while a prefetch is
       outstanding
   * - ``prefetch_waits_slot15``
     - ``prefetch_slot15``
     - a prefetch read of a load that trained before a demand read took
       ID 15
   * - ``prefetch_queue_full``
     - ``prefetch_flush_generation``
     - a line left out before a later line of the same load and page,
       which only a full queue explains
   * - ``prefetch_drop_miss``
     - ``prefetch_checks``
     - a line passed over for a later one whose page was not walked since
       the last sfence.vma or reset, or whose walk faults
   * - ``prefetch_drop_permission``
     - ``prefetch_checks``
     - the same for a walked page that the training context may not read
   * - ``prefetch_drop_region``
     - ``prefetch_checks``
     - the same for a line outside the region
   * - ``prefetch_drop_canonical``
     - ``prefetch_checks``
     - the same for a non-canonical address, or one at or above 2^40
       without translation
   * - ``prefetch_catch_up``
     - ``prefetch_lines``
     - a prefetch read of a footprint below ``D`` of a first confident
       load
