Design review
=============

The architecture was reviewed before any RTL was written, and a second
review of the plan followed. Each finding below gives the case that broke
the plan, how serious it was, what was changed, and the test or run that
covers it now. Test names are those of ``dv/tb/tests.txt`` (run by
``make test``) unless another target is named.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A compare that builds one mask EG from eight micro-ops advanced
       destination progress on the first partial write, so a chained
       ``vfirst.m`` or masked load read stale bits.
     - high
     - Every body EG is written once with its final value, and progress
       advances on that write. Mask results are collected in the pipe.
     - ``chain``, ``integer``, ``random_*``; the scoreboard testbench
       (``make test``, unit ``seq``)
   * - 2
     - ``vmslt.vx v0,v8,a0`` at e32 m1: the second micro-op read v0 before
       the first wrote it and wrote old bits back.
     - high
     - The mask collector reads the old destination EG once and writes the
       merged EG once.
     - ``integer``, ``random_*``
   * - 3
     - An FP reduction and a running ``vfmul`` fed the FMA together and
       deadlocked in the next iteration.
     - high
     - Age decides access to the FP lanes. The sequencer has the two age
       checks (an FP reduction waits for older FP-pipe instructions, an
       FP-pipe instruction waits only for older FP reductions), and the FP
       and permute pipes ask them before an instruction enters the lanes.
     - ``fp_age`` (the dot-product loop over two strips, and FP work right
       behind and ahead of FP reductions), ``random_fp_red``, the
       scoreboard testbench (unit ``seq``) and the checker's ``a_fpu_age``
       and ``a_prm_age``
   * - 4
     - A load writeback took bank 0 in the cycle a chained ``vadd`` needed
       it, and the ``vadd`` missed the 4-cycle target.
     - medium
     - Execution pipes win a bank over load writeback, and a load write
       that has waited ``KDY_VRF_WR_AGE`` cycles wins in turn.
     - ``chain_timing`` (measures 3 cycles against the 4-cycle target),
       ``chain``, ``bank_conflict``
   * - 5
     - ``vle32.v`` at vl = 5 read whole beats, so tail bytes crossed the
       bus; a masked ``vle8`` read 15 inactive bytes per beat.
     - medium
     - Reads carry only active bytes: full beats where all 16 bytes are
       active, element-sized INCR bursts elsewhere.
     - the harness's bus-byte monitor in every test, ``unit_stride``,
       ``offgrid``; for strided, indexed and segment accesses
       ``stride_negative``, ``index64_sew8``, ``random_access_*``
   * - 6
     - A younger ``vsetvli`` changed vtype while an older load was still
       in translation, and a ``vle8ff.v`` trim raced younger instructions.
     - high
     - Every instruction waits at the issue gate while a memory instruction
       is in translation; a trim reaches vl before the gate reopens.
     - ``ff_trim``, ``fault_restart``, ``random_xlate_*``; for strided,
       indexed and segment accesses ``ff_element``, ``segment_restart``,
       ``segment_field_fault``, ``random_access_xlate_*``
   * - 7
     - A new ASID without ``sfence.vma`` hit a micro-TLB entry of the old
       process.
     - high
     - The ASID travels with each instruction, and the micro-TLB is emptied
       when it changes.
     - ``asid``; the address-check testbench (unit ``adr``)
   * - 8
     - A scalar store committed while an older vector load waited on a
       walk, so the load read the newer value.
     - high
     - The query port answers scalar stores and loads, and hits on
       untranslated vector accesses and on outstanding vector lines.
     - ``query``
   * - 9
     - An R error and a B error in one cycle: one bus-error report was
       lost.
     - medium
     - One holding register per channel, whose ready drops while its report
       waits.
     - ``berr_pair``, ``random_errors``; the reorder-buffer testbench (unit
       ``rob``)
   * - 10
     - ``vfirst.m`` at vl = 0 returned done and left the scalar register
       stale.
     - medium
     - At vl = 0 only register and memory writes are suppressed; scalar
       results are still returned, and the dispatch unit sends these
       instructions to the permute pipe even with an empty body.
     - ``scalar_vl0``; the empty-body rule is covered by ``integer`` and
       ``unit_stride``
   * - 11
     - Responses only at completion put ``vsetvli`` behind the previous
       store, about 276 cycles for the a+b=c loop.
     - high
     - Responses leave in order as soon as they are final; load and store
       queues hold four instructions each.
     - ``early_response`` (the ``vsetvli`` and ``vadd`` responses come
       before the older store's last B and the older load's last R beat);
       ``abc_loop`` (the loop takes 217 cycles against the 240-cycle
       target)
   * - 12
     - The reorder buffer in flops costs about 3,100 µm².
     - none
     - No change: the RAM wrapper maps the 64 x 128 buffer to two 1R1W
       register-file macros.
     - ``make synth``, which fails unless both macros appear (458.6 µm²
       together); lint of the ``KDY_ASAP7`` build (``make lint``)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - ``vfwcvt.f.xu.v`` at e16 turns 16-bit integers into binary32, which
       is legal, but a check of SEW against 32 and 64 trapped it.
     - medium
     - The FP rule checks the EEW of each floating-point operand, in the
       decoder and in the model.
     - ``fp_eew``
   * - S2
     - ``vse32 A; lw A; vse32 B``: the held ``lw`` could read B's data, or
       hang behind B's page fault.
     - high
     - The core dispatches a vector memory instruction only after older
       scalar loads have their data and older scalar stores are visible
       (interface specification, section Ordering).
     - the harness's core model follows the rule in ``query`` and
       ``random_xlate_*``
   * - S3
     - ``sfence.vma`` emptied the micro-TLB before an older store of a
       page-table entry had its B, so a walk could cache the old entry.
     - high
     - ``sfence.vma`` waits until the store table is empty as well.
     - ``sfence``
   * - S4
     - Two loads of one address could see a value from another agent out
       of order: a younger scalar load ran past an older vector load, or
       two vector loads returned on different IDs in either order.
     - medium
     - Scalar loads hit on outstanding vector loads of the same line, and
       a vector load request waits for older outstanding reads of its line.
     - ``query``, ``load_load`` and the harness's bus-ordering check in
       every test (no read of a byte while an older read of it is still
       outstanding); within one instruction ``stride_x0``,
       ``stride_zero_reg`` and ``index_duplicates``

Ordering models
---------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - With a one-entry store table, a load recorded store S1, S1 was
       freed, and S3 took the entry with S1's generation bit and recorded
       the load. A wait that compares index and generation only at issue
       matched S3, and the load and S3 waited on each other.
     - high
     - Each wait is a flag that clears in the first cycle the recorded
       entry is gone and is never set again.
     - the message model (``make model``), ``ordering_wrap``,
       ``ordering_wrap_xlate``

Coalescing review
-----------------

The change to segment-per-cycle checking and line-request coalescing (row
space, pitch and reversed beats between the address check and the load and
store units) was reviewed before its units were merged, from the
requirements, the architecture, the request plan and the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - ``vlse32.v`` at e32 m1, vl = 8, base ``0x80001004``, stride 4: the
       plan merged the whole line while the specification's table bounded
       every merge by a row, so the model and the design would have issued
       different reads.
     - medium
     - The specification bounds linear merges (a stride of EEW, indices
       stepping by EEW) by the line only, and pitched, reversed and indexed
       segment merges by the row as well. The model follows the same table.
     - ``stride_coalesce``, ``stride_pitch``, ``index_pitch`` and the bus
       shape check of the coalescing tests
   * - C2
     - Masked ``vlse32.v`` with stride -4, base ``0x80001004``, v0 =
       ``0xF7``: a reversed request read at ascending addresses delivered
       its upper EG before its lower one, and the load unit retired the
       lower EG early.
     - high
     - Reversed requests stay within one row, so their image never spans
       two destination EGs, and the load unit keeps every transfer of such
       a request on its lower EG.
     - ``stride_descending``, ``stride_negative``, ``coalesce_errors``
   * - C3
     - ``vlseg3e8.v`` at e8 m1, vl = 32, base ``0x80001000``: the
       specification did not say how segment 21, which crosses the line,
       merges.
     - low
     - A segment that crosses a line is split at the line, and each piece
       merges by the rules of its own line.
     - ``segment_coalesce``, ``segment_page``
   * - C4
     - Unaligned unit-stride segment bases split the beat at every row
       boundary into element transfers, and one row image serialises the
       fill and the field writes.
     - low (performance)
     - Stated in the specification. A second row image was weighed
       (about 350 µm² in each of the eight units) and not built.
     - ``segment_rate``, ``row_rate`` (measured, no required figure)
   * - C5
     - A load request's row must come from its first enabled position, not
       from bits 10 to 7 of its offset, and bytes of a partly active beat
       that are not enabled must not enter the row image.
     - high
     - The load unit places returned bytes by their own positions and
       merges only enabled bytes.
     - ``segment_coalesce``, ``random_coalesce_*``, the row image testbench
       (``dv/unit/ldu_row``)

Half-precision and bfloat16 review
----------------------------------

The Zvfh and Zvfbfmin change to the plan was reviewed against the rest of
the plan and the ratified specifications before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 13
     - ``vfncvt.rtz.x.f.w v1, v2`` at e8 mf2 with element 0 = ``0xC580``
       (-5.5): only two of the six conversions of Zvfh were legal at SEW
       8, so dispatch trapped where ``0xFB`` with NX is expected.
     - high
     - All six SEW 8 conversions are legal (vfwcvt.f.x.v, vfwcvt.f.xu.v,
       vfncvt.x.f.w, vfncvt.xu.f.w, vfncvt.rtz.x.f.w,
       vfncvt.rtz.xu.f.w), and the illegal-instruction list names the
       exception.
     - ``half_byte_convert`` (each from e8 mf8 to m4), ``fp16_sweep``,
       the golden program ``cases_half`` (``make golden``), the decoder
       testbench
   * - 14
     - ``vfncvt.rod.f.f.w`` at e16 on ``0x3F801000``: the expected
       ``0x3C01`` with NX could not come from softfloatpy, which has no
       round-to-odd mode.
     - medium
     - The reference is the round-toward-zero result with the inexact bit
       ORed into its lowest bit, with the round-toward-zero flags, at SEW
       16 and 32.
     - ``half_round_odd``, ``cases_half``, the converter testbench
       (``dv/unit/cvt``), the model's softfloatpy check
   * - 15
     - The budget lines added up to exactly 50,000 µm² with the margin, and
       the change stated no cost.
     - low
     - The feature may take up to 1,500 µm² of the margin, and its cost is
       measured by ``make synth``.
     - ``make synth`` (README, Results)
   * - 16
     - ``vfwadd.wf`` or ``vfmerge.vfm`` at e16 with f[rs1] =
       ``0x0000_0000_0000_3C00``: only the .vf forms, vfmv.v.f and
       vfmv.s.f were NaN-box checked, so 1.0 was used instead of the
       canonical NaN.
     - medium
     - Every FP scalar operand at SEW 16 is NaN-box checked (.vf and .wf
       forms, vfmerge.vfm, vfmv.v.f, vfmv.s.f and the FP slides).
     - ``half_nanbox``, ``cases_half``, ``random_fp16_*``

Bit-manipulation review
-----------------------

The Zvbb change to the plan was reviewed against the rest of the plan and
the ratified vector cryptography specification before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - ``vzext.vf2`` (OPMVV 010010, vs1 00110) shares VXUNARY0 with
       ``vclz.v``, and ``viota.m``, ``vid.v``, ``vwadd.wv`` and
       ``vredand.vs`` share funct6 values with ``vror``, ``vwsll`` and
       ``vandn`` under other funct3 values. Treating the whole funct6 space
       as Zvbb made them illegal, and ``vror.vi v4, v8, 40`` at e64 (bit 26
       set, funct6 010101) trapped as a ``vrol.vi`` that does not exist.
     - medium
     - Decode takes funct3, funct6 and the vs1 field of VXUNARY0 together.
       OPIVI 010100 and 010101 are both ``vror.vi``.
     - ``zvbb_decode`` (every RVV 1.0 instruction on these funct6 values
       beside the new ones, each with its verdict, and ``vror.vi`` with
       every immediate at every SEW), ``zvbb_values``, ``random_zvbb_*``
   * - 18
     - ``vclz.v v0, v8, v0.t`` at e8 m1 with vl = 32 overwrote EG 0 of v0
       with counts, and EG 1 took its mask bits from them.
       ``vclz.v v3, v8`` at m2 (vd not aligned) fell through the same gap.
     - low
     - Single-width Zvbb instructions take the register checks of any
       single-width instruction (alignment to LMUL, vd not v0 when
       masked), and vwsll those of ``vwaddu.vv``.
     - ``zvbb_illegal`` (both cases from vstart 3, then every form at
       every SEW and the widening overlaps of ``vwsll``), ``zvbb_vwsll``
   * - 19
     - A 64-bit ``vcpop.v`` built from byte counts and three dependent
       adds did not fit the execute stage beside the adder, and its
       fallback to the rounding path made a chained ``vcpop.v`` write 4
       cycles after the load (5 with one bank conflict).
     - medium
     - The counts settle in the execute stage at every SEW, the 64-bit
       one through a carry-save tree of the byte counts and one short add.
       There is no fallback path.
     - ``zvbb_chain`` (a chained ``vcpop.v`` at e64 must write within 4
       cycles of the load's first EG write, and measures 3), ``zvbb_rate`` (one EG per cycle from registers),
       ``make synth``

AES review
----------

The Zvkned change to the plan was reviewed against the rest of the plan,
the integer pipe's result paths and the requirements before its RTL was
written.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 20
     - ``vaesef.vs v8, v26`` at m8 followed by an independent
       ``vadd.vv``, or ``vmacc.vv`` followed by ``vaesem.vs``: the plan
       kept order only within one AES instruction, so two results could
       reach the integer pipe's write register in the same cycle and one
       be lost.
     - high
     - The AES path follows the integer pipe's rule for result paths. A
       micro-op enters a path only when no other path holds a result, so
       results reach the write register in micro-op order, and a change
       of path costs the old path's drain.
     - ``zvkned_pairs`` (every ordered pair of the direct, rounding,
       multiplier, divider and AES paths back to back), the integer pipe's
       checker (at most one result per cycle into the write register)
   * - 21
     - ``vle32.v`` then a chained ``vaesz.vs`` at m8 with the fixed
       24-cycle memory: the AES write of EG k meets the load's write of EG
       k + 4 in the same bank, the execution pipe wins, and the load slips
       one cycle every four EGs, so 16 EGs take about 20 cycles, not 16.
     - low
     - The one-EG-per-cycle rate is stated for state and keys already in
       registers. The write priority stays, because it keeps the 4-cycle
       chain of ``vadd`` (row 4). The chained figure is measured and given
       in the README.
     - ``zvkned_chain``, ``zvkned_rate``
   * - 22
     - The plan kept the FIPS 197 known-answer vectors as test fixtures,
       but an outside data set must not be committed, and only the few
       figures that a test needs may be typed in.
     - low
     - The AES-128 and AES-256 examples and key expansions of FIPS 197
       are typed into the test, which cites the standard by title and
       section.
     - ``zvkned_fips``

Misaligned-element review
-------------------------

The change that accesses misaligned elements in hardware was reviewed
against the rest of the plan, the memory path as built and the
requirements before its RTL was written. Misaligned unit-stride, strided,
indexed and segment accesses, line and page crossings, faults and the
stated rates were worked through it.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 23
     - ``vlse32.v`` from 0x1001 with stride 6: element 10 spans 0x103D to
       0x1040, so its piece in line 0x1000 holds bytes 61 to 63. The load
       unit saw these bytes inside one 4-byte chunk and sent the piece as
       one burst with no idle cycle after it, but the piece needs two
       bursts (1 byte, then 2). Bytes 62 and 63 were never read, the
       request never ended and the unit hung.
     - high
     - The one-burst flag is set only when the bytes of a request form
       exactly one naturally aligned chunk no wider than the data EEW.
     - ``misal_pieces`` (pieces of 3, 5, 6 and 7 bytes at line ends at
       EEW 32 and 64, strided, indexed, zero-stride and segment, on three
       seeds and ready patterns)
   * - 24
     - ``vlseg2e32.v`` with vl = 3 from 0x2000 (aligned): taking the
       largest aligned chunk read bytes 16 to 23 as one 8-byte transfer
       that carried two fields, where two 4-byte transfers had carried one
       each. This broke the bus rule that the testbench checks and made
       aligned masked loads use more reorder-buffer slots.
     - medium
     - No chunk is wider than the data EEW, so an aligned request splits
       exactly as before. The interface states the read rule for
       misaligned requests: a narrow transfer carries only active bytes,
       at most EEW of them, at a multiple of its size.
     - ``misal_aligned_bursts`` (aligned masked and segment loads keep
       one element-sized transfer per field), the bus checker's read rule
       in every test, the burst split testbench (``make
       unit-test-ldu_ar``)
   * - 25
     - ``vle32.v`` at m8 from 0x4F01 against the same load from 0x4F00:
       the last element crosses into page 0x5000, which the aligned load
       never touches. With a micro-TLB miss there, the walk alone exceeds
       the 12-cycle bound.
     - medium
     - The bound is stated for a misaligned access that touches no page
       that the aligned one does not. The new-page case is measured and
       given in the README beside it.
     - ``misal_rate`` (the bound on one page for ``vle32.v`` and
       ``vse32.v``, and both into a page that misses in the micro-TLB,
       reported)
   * - 26
     - ``vse32.v`` at m8 from a line start plus 1: every full line starts
       at a destination offset that is not a multiple of 16, so its
       store-table entry reads five source EGs for four W beats, and the
       store runs about 20 % below a 16-byte-aligned one over its whole
       length. Any store whose base is not 16-byte aligned already did
       the same.
     - low
     - The rate claim compares a misaligned store with an element-aligned
       one at the same line offset, and the 12-cycle bound on the last B
       still holds. The gather stage is unchanged.
     - ``misal_rate``
   * - 27
     - ``vle32.v`` from 0x1001: the invariants of the requirements still
       said that a misaligned element traps, and the plan let the
       requirements decide where the two differed.
     - low
     - Hardware-handled misaligned elements are listed as later work in
       the requirements, and the plan states that this item replaces the
       trap from this release. The tests that expected the trap keep
       their cases and now check the access, and the README says that the
       behaviour changed.
     - ``misaligned``, ``half_mixed``, the golden comparison's
       ``sweep_misaligned`` (``make golden``)

Stride prefetcher review
------------------------

The stride prefetcher was reviewed against the rest of the plan, the memory
path as built and the requirements before its RTL was written. Flushes
with prefetches in flight, the cold-line budget, the privilege of the CSR
access and bus errors on prefetch reads were worked through it.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 28
     - ``csrw kdypf, x0`` while a checked line waits in the one-entry
       register behind four outstanding prefetches: the write emptied only
       the table and the queue, so the line went out on AR after the
       prefetcher was disabled and after ``idle_o`` had risen. sfence.vma
       and a narrowed region had the same hole, so firmware could not keep
       prefetches off a range before remapping it.
     - high
     - A write to ``kdypf`` and sfence.vma drop every prefetch that AR has
       not taken (generation, queue, lookup, register), AR takes a
       prefetch only while EN is set, and ``idle_o`` covers every stage.
     - ``prefetch_flush`` (a write of the same value, a write of 0 and
       sfence.vma with lines in the register, the lookup and the queue
       behind 16 outstanding prefetches), ``prefetch_flush_generation``
       (the same flushes while lines are generated),
       ``prefetch_lines_stall`` (prefetch reads held back by a stalled AR
       while ``idle_o`` is watched)
   * - 29
     - a+b=c over 64 strips on cold lines: every prefetch held a
       reorder-buffer slot for a 96-cycle read and at most four were
       outstanding, so prefetches carried one line per 24 cycles while the
       loop reads one every 4 to 5, and 16 slots bound any design to about
       130 % of the warm time. The 125 % target could not be met.
     - high
     - Prefetches leave the reorder buffer. All use read ID 15, up to 16
       are outstanding with a queue of their line addresses, demand reads
       take slot 15 only while no prefetch is outstanding, and the buffer
       allocates any free slot with a queue of the delivery order. The
       cold-line latency is 80 cycles, and the target is stated at D = 3
       against the warm loop with the prefetcher enabled.
     - ``prefetch_rate`` (every distance and the disabled case),
       ``prefetch_slot15``, ``prefetch_slot15_2``, ``abc_loop_prefetch``,
       ``vluxei32_rate_prefetch``, ``chain_timing_prefetch``
   * - 30
     - M-mode firmware with MPRV = 1 and MPP = S writes ``kdypf``: the unit
       checked the dispatch port's privilege, which is that of data
       accesses, and trapped a legal M-mode access.
     - medium
     - The core checks the privilege of the CSR address, as for every
       machine-level CSR, and sends only M-mode accesses. The interface
       specification states this duty, and the unit never checks the
       privilege of a ``kdypf`` access.
     - ``prefetch_mprv`` (writes and reads with the data privilege at S
       and U that take effect)
   * - 31
     - A region of 2 GB over 1 GB of DRAM and a loop that ends near its
       top: prefetches past the end get DECERR, and the plan dropped the
       error, which broke the requirement that the bus-error output carries
       any SLVERR or DECERR and hid the misconfiguration.
     - medium
     - Prefetch errors are reported on the bus-error output with their line
       address and the prefetch flag ``berr_pf_o``.
     - ``prefetch_errors``, ``prefetch_errors_2`` (SLVERR and DECERR on
       prefetch beats, each reported at its line with its flag, no
       architectural change, and the first later demand read of each
       failed line with its own report)
