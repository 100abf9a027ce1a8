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

Planned cases
-------------

The cases below belong to parts that are not built yet. Their rules are in
the interface specification or the architecture, and each becomes a test in
the landing that builds its part.

.. list-table::
   :header-rows: 1

   * - Case
     - Expected outcome
     - Part
   * - ``vsetivli t0,0,e32,m1`` then ``vfirst.m a0,v0``, ``vcpop.m`` and
       ``vmv.x.s``
     - scalar results -1, 0 and element 0, with no register write
     - permute pipe
   * - ``vcompress``, reductions, ``viota``, ``vcpop.m``, ``vfirst.m`` and
       ``vmsbf/sif/sof`` with vstart not 0
     - illegal instruction
     - permute pipe
   * - ``vluxei32.v`` at m8 with random indices over 64 KB
     - at least 0.5 elements per cycle
     - indexed loads
