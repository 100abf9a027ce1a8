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
   * - ``vfwcvt.f.xu.v``, ``vfwcvt.f.x.v`` at e16 m1, and ``vfncvt.x.f.w``,
       ``vfncvt.xu.f.w`` and their ``rtz`` forms at e16
     - legal, because the floating-point operand is binary32; the sweep of
       FP instructions also covers SEW 16 for these conversions
     - FP lanes
   * - ``vfredusum.vs`` chained behind a running ``vfmul.vv`` in a dot
       product loop, two iterations
     - the reduction starts after the older ``vfmul`` has left the FP lanes,
       and the next ``vfmul`` waits only for the older reduction; no
       deadlock
     - FP lanes, permute pipe
   * - ``vluxei32.v`` at m8 with random indices over 64 KB
     - at least 0.5 elements per cycle
     - indexed loads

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
