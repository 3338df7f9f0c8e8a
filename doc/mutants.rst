==================
Wryneck-PF Mutants
==================

1. Design
=========

The mutant table ``dv/mutants/mutants.tsv`` holds 34 one-line faults in the
RTL. Every row is a deliberate test fault. It gives the file and the line, the
operator, whether the line is control or data logic, the make target of the
unit test that is expected to catch it, and the old and the new text. A fault
is applied only to a copy of the tree and is never part of the product.

The lines were drawn once with ``shuf`` across the units by
``scripts/mutant_draw.py``, which applies the first operator of its fixed list
that fits the line. Later draws only add rows, and ids are never reused. A row
leaves the table only when its line is gone or the mutant does not build.

2. Operation
============

``make mutants`` runs ``scripts/mutants.sh`` with ``build/mutants`` as its
folder. The script first checks that the tree compiles with slang. For every
row it then copies the tracked and untracked files under ``Makefile``,
``rtl``, ``dv`` and ``include`` into a folder of its own, replaces the old
text on the line nearest the recorded line number, compiles the copy with
slang and runs the row's test in it. A row whose test passes and that has an
entry in ``dv/mutants/equiv.tsv`` is then checked for equivalence with eqy
(section 3).

Rows with a proof start first, followed by the rows of the longer tests
(``unit-combine``, ``unit-mdc``, ``unit-rank``, ``unit-pctab``, ``unit-pfq``),
so that a long row does not start last. The script accepts the variables
below.

======================== ============== =========================================
Variable                 Default        Meaning
======================== ============== =========================================
``MUTANT_JOBS``          (nproc + 1)/2  rows run at the same time
``MUTANT_TIMEOUT``       2400           wall-clock limit of one test, in seconds
``MUTANT_PROOF_TIMEOUT`` 2400           wall-clock limit of one eqy proof, in
                                        seconds
``MUTANT_PROOF_JOBS``    2              eqy partitions proved at the same time
``MUTANT_ONLY``          (all)          comma-separated ids to run
======================== ============== =========================================

Every unit testbench but that of ``wry_pfq`` builds with ``verilator -j 2``, so the default number of
rows keeps the machine about fully loaded. ``.ci/run`` starts the target
beside ``make test`` and ``make formal`` at nice 5, with ``MUTANT_JOBS`` at
half the processors (one on 2 cores), because the longest rows would
otherwise end after the rest of the run. The ``unit-pctab`` row starts first,
since its testbench takes the longest to build. ``make formal`` gets three
eighths of the processors, and the runner of the full build in ``make test`` keeps half as
run slots of its own beside the ``-j`` limit of make (*Wryneck-PF Top-Level
Verification*, section 10.5). Every copy compiles through ccache with the
cache of the tree (``CCACHE_DIR``, ``build/ccache`` by default), so the
Verilator run-time library and the files that a fault leaves unchanged are
compiled only once in a run. In a trial on ``unit-mdmem`` a copy with M06
took 6.4 s of compile CPU against 34.3 s for the tree. The unit tests of ``wry_rank`` and
``wry_combine`` are built with ``--unroll-count 4 --unroll-stmts 100``, which
keeps the candidate loops rolled in the C++ model and about halves the build time of
these two tests without changing what they check. The unit tests of ``wry_pfq``
and ``wry_combine`` are compiled at ``-O0``. For ``wry_pfq`` this cut the
build from 675 s to 157 s of CPU for a run of about 4 s, and for each variant
of ``wry_combine`` build and run together fell from 140 s to 99 s.

Rows M32 to M35 lie on translation lines of the issue stage. They were drawn
with the candidate rule and the ``shuf`` order of ``scripts/mutant_draw.py``,
limited to the translation lines of ``wry_pfq*.sv``, ``wry_evin.sv`` and
``wry_pctab_req.sv`` outside their assertion sections, with loop bounds left
out and two control and two data rows taken. Every row rebuilds its
testbench, so the four rows must stay within 8 minutes of one core, and the
draw was then limited to the files that ``unit-pfq`` tests. In a trial on one
core, ``unit-evin`` killed faults on ``wry_evin.sv`` lines 93 (``ne-to-eq``)
and 223 (``eq-to-ne``), but took 409 and 429 s, so neither row was kept. No
row of ``wry_pctab_req.sv`` was run, because the ``wry_pctab`` testbench alone
takes 430 s or more of one core to build.

Each row ends with one of the statuses below. The target passes only when
every row is killed, proved equivalent or waived, and at most two rows are
waived.

==================== ======================================================
Status               Meaning
==================== ======================================================
``KILLED``           the test failed on the copy
``EQUIVALENT, eqy``  the test passed, and eqy proved the mutated unit
                     equivalent to the unit in the tree
``SURVIVED``         the test passed and no proof succeeded
``SURVIVED, waived`` the test passed, and ``dv/mutants/waived.tsv`` holds a
                     reason for the row
``GONE``             the old text is no longer in the file
``NOBUILD``          the copy does not compile with slang
``TESTBUILD``        the testbench did not build on the copy
``TIMEOUT``          the test or the proof ran past its wall-clock limit
==================== ======================================================

A failure to compile and a wall-clock time-out are never counted as kills.
The watchdog of a testbench, which counts cycles, is a kill. The unit tests
of ``wry_mdmem`` and ``wry_rowupd`` stop their simulation after 300 s and
print ``wall-clock time-out`` when they do, and the script reads that line as
a time-out. A testbench that does not build is recognized by Verilator's
``Exiting due to`` line or a C++ compiler error in the test output. When the
old text has moved, the table printed by the script gives the line where it
was found.

3. Equivalence proofs
=====================

``dv/mutants/equiv.tsv`` names, for each row that is to be proved, the unit
to compare, its source files, the proof depth, the signals that must not be
matched by name, reduced package sizes, the submodule instances to cut out
and options. The script writes an eqy configuration that reads the unit from
the tree as gold and from the mutated copy as gate with
``read_slang -D SYNTHESIS``, flattens both with ``prep -flatten`` and
``opt_clean -purge``, and proves every partition with the ``sat`` strategy
(stopped after 60 s) and then, for the partitions left, the ``sby`` strategy
(``smtbmc bitwuzla``, ``xprop off``). Both strategies prove by induction up to
the listed depth, and a partition counts only when the induction step
succeeds. The proof passes only when eqy reports the designs equivalent.

The configuration has three further parts.

* A cut instance is removed with Yosys ``expose -evert`` on both sides. Its
  inputs become outputs of the unit and are compared, and its outputs become
  free inputs. This is sound because the cut submodule is the same on both
  sides, so equal inputs give it equal outputs.
* eqy forms one partition per net rather than per bit (``merge * \1``), which
  keeps the 512-bit rows and the wide request queues at a few hundred
  partitions. The option ``bits`` keeps the partitions per bit, because the
  eqy partitioner crashes on the merged ``wry_mdc_lookup``.
* The option ``zero`` runs ``setundef -zero`` on both sides, so that an
  out-of-range read is taken as zero. No row uses it, because no array of
  the RTL is read out of range.

The rows proved this way are listed below. The depth is the induction depth
of both strategies.

===== ==================== ============================================== =====
Id    Unit                 Why the change is not observable               Depth
===== ==================== ============================================== =====
M10   ``wry_mdc_lookup``   ``tw_valid_q`` is read only together with      4
                           ``s1_first_q``, which is low after reset, and
                           both load on the first edge
M13   ``wry_rank``         on a tie the running maximum of ``ctx`` is     4
                           written again with the same value
M22   ``wry_mdc_wb``       the entries are read through an index of the   4
                           entry width, so the two extra iterations of
                           the issue selection examine entries 1 and 0,
                           which the later iterations examine again, and
                           the lowest pending entry is still chosen
M23   ``wry_rank_matrix``  the extra key lies past the end of the array   4
                           and its write is discarded
M28   ``wry_pctab``        the extra reset iteration writes index         4
                           ``PC_ENTRIES``, past the end of every entry
                           array, and the write is discarded
===== ==================== ============================================== =====

The proofs run at the sizes, cuts and options below. The full sizes did not
finish within the limit, because reading and partitioning ``wry_rank`` and
``wry_pctab`` take longer than the proof itself.

===== ================================================ ===================== =======
Id    Reduced sizes                                    Cut instances         Options
===== ================================================ ===================== =======
M10   2 sets, 4 MSHRs, 2 writeback entries, 8 waiter   none                  bits
      slots
M13   5 candidates (``STREAM_CANDS=3``,                ``u_matrix``,         none
      ``ROW_ENTRIES=2``)                               ``u_place``
M22   2 writeback entries                              none                  none
M23   none                                             none                  none
M28   8 entries (``PC_SETS=2``)                        ``u_reqbuf``,         none
                                                       ``u_hist``,
                                                       ``u_keys``
===== ================================================ ===================== =======

For M10, ``tw_valid_q`` and ``s1_first_q`` are not matched, so that eqy
proves the outputs of the pair together by induction rather than each flop
alone. The reasons of M13, M23 and M28 do not depend on the sizes. For M28,
Yosys gives the mutated ``wry_pctab`` the same netlist as the tree, because
slang drops the out-of-range write.

4. Waivers
==========

Two rows are waived with a reason in ``dv/mutants/waived.tsv`` (``id``, tab,
reason). Both change a value that is free under the specification, so no
test can tell them apart from the tree and they are not equivalent either.

===== ============================ ==========================================
Id    Change                       Reason
===== ============================ ==========================================
M02   ``s1_evicted_q`` is set      the fill then takes the lowest invalid way
      after a walker eviction      it may use, which is the evicted way
      instead of a fill eviction   except after an invalidate walk of an
                                   unfenced partition clears a way with a
                                   training in flight. Both are legal victims
                                   and the row data is the same.
M11   an unused row candidate      neither the cut nor ``wry_rank`` reads the
      carries position 15          fields of an invalid candidate, and they
      instead of 0                 have no specified value
===== ============================ ==========================================

5. Changes to the table
=======================

The table was changed as listed below after the first run.

===== ======================================================================
Id    Change
===== ======================================================================
M02   moved to ``wry_mdc_lookup.sv`` when ``wry_mdc`` was split, with
      ``OP_FILL`` renamed to ``MDC_OP_FILL`` on the line
M04   moved to ``wry_mdc_lookup.sv`` in the split, where the way tag is now
      read as ``tags_now[w].tag``
M08   moved to ``wry_mdc_resp.sv`` in the split
M10   moved to ``wry_mdc_lookup.sv`` in the split
M14   renamed in the split (``s1_valid``, ``s1_op``, ``MDC_OP_REPLAY``)
M11   whitespace of the line changed by Verible
M20   whitespace of the line changed by Verible
M03   left the table, because its line (``if (count_q != '0) begin`` in
      ``wry_pfq_lbuf.sv``) is gone since the issue stage handles four lines
      per cycle
M31   drawn to replace M03 with ``mutant_draw.py --count 1 --kind control``
      across all eleven units, so that 15 rows stay in control logic
M12   its line (the write slot of a second error in one cycle) is gone since
      errors leave ``wry_mdmem`` as a partition mask, and the row now turns
      the count of write errors still owed to the PMU from an add into a
      subtract
M18   its line (the read pointer of the error queue) is gone for the same
      reason, and the row now clears the mask bit of a failed write
M01   its line, a continuation line of an assertion of ``wry_rowupd.sv``, is
      gone since that assertion was replaced. The row was drawn again with
      the candidate list and seed of ``mutant_draw.py``, keeping the first
      ``eq-to-ne`` control line of ``wry_rowupd.sv`` outside its assertions,
      and now breaks the slot compare that forwards the previous result
M07   recorded line brought up to 158, where the text already stood
===== ======================================================================

In every moved or renamed row the operator and the fault are those of the
first draw, and only the file, line and texts follow the RTL. Line numbers
of the other rows were brought up to date. In the run of section 6 the old
text of M01, M02, M04, M07, M10, M14, M19, M25 and M28 was found below its
recorded line, after edits above it, and the table now gives the new lines.
No text changed in that run.

6. Results
==========

The table below gives every row in the CI run of revision 0ac72da, where
``make mutants`` ran with ``MUTANT_JOBS=4`` on 8 cores beside ``make test``
and ``make formal`` and passed with ``30 passed, 0 failed`` in 885 s. These
are deliberate test bugs, applied to copies of the tree. The column "Line"
is the line recorded in the mutant table, and "Now at" the line of the
present tree at which the script found the old text (section 2). The column
"Time" is the wall time of the row, from the copy to the end of the test or
the proof. Rows M32 to M35 were not part of that run. Each was run alone on
revision 2b23a77 with ``MUTANT_ONLY=<id> MUTANT_JOBS=1 scripts/mutants.sh`` at
nice 5, held to one core with ``taskset`` on a machine whose eight cores were
all busy, and its time comes from that run.

=== ======================== ======= ============ ================ ======== ========
Id  Line                     Kind    Test         Status           Time (s) Now at
=== ======================== ======= ============ ================ ======== ========
M01 wry_rowupd.sv:318        control unit-rowupd  KILLED                175
M02 wry_mdc_lookup.sv:616    data    unit-mdc     SURVIVED, waived       93 660
M04 wry_mdc_lookup.sv:239    control unit-mdc     KILLED                 79 245
M05 wry_combine_cut.sv:189   control unit-combine KILLED                 52
M06 wry_mdmem.sv:475         data    unit-mdmem   KILLED                 13 492
M07 wry_combine.sv:158       control unit-combine KILLED                 52
M08 wry_mdc_resp.sv:157      data    unit-mdc     KILLED                198
M09 wry_pfq_mdpf.sv:114      control unit-pfq     KILLED                 73
M10 wry_mdc_lookup.sv:602    control unit-mdc     EQUIVALENT, eqy       145 646
M11 wry_combine_merge.sv:129 data    unit-combine SURVIVED, waived      156
M12 wry_mdmem.sv:535         data    unit-mdmem   KILLED                 11 554
M13 wry_rank.sv:102          data    unit-rank    EQUIVALENT, eqy        51
M14 wry_mdc.sv:522           control unit-mdc     KILLED                103 588
M15 wry_pfq_mdpf.sv:148      data    unit-pfq     KILLED                 82
M16 wry_mdc_miss.sv:191      control unit-mdc     KILLED                174 213
M17 wry_rank.sv:125          control unit-rank    KILLED                 13
M18 wry_mdmem.sv:521         data    unit-mdmem   KILLED                 10 540
M19 wry_pfq.sv:587           control unit-pfq     KILLED                 67 592
M20 wry_mdc_miss.sv:145      data    unit-mdc     KILLED                182 167
M21 wry_pfq_mdpf.sv:155      data    unit-pfq     KILLED                 61
M22 wry_mdc_wb.sv:128        data    unit-mdc     EQUIVALENT, eqy       136
M23 wry_rank_matrix.sv:22    data    unit-rank    EQUIVALENT, eqy        47
M24 wry_mdmem.sv:577         control unit-mdmem   KILLED                 11 596
M25 wry_thr.sv:371           control unit-thr     KILLED                 59
M26 wry_mdc_miss.sv:230      control unit-mdc     KILLED                 98 257
M27 wry_pfq_mdpf.sv:127      control unit-pfq     KILLED                 53
M28 wry_pctab.sv:343         data    unit-pctab   EQUIVALENT, eqy       836 345
M29 wry_mdmem.sv:244         data    unit-mdmem   KILLED                 12
M30 wry_pfq_mdpf.sv:222      data    unit-pfq     KILLED                 44
M31 wry_rank.sv:241          control unit-rank    KILLED                 15
M32 wry_pfq_xlat.sv:91       control unit-pfq     KILLED                127
M33 wry_pfq_xlat.sv:159      control unit-pfq     KILLED                 74
M34 wry_pfq.sv:283           data    unit-pfq     KILLED                 65
M35 wry_pfq_xlat.sv:143      data    unit-pfq     KILLED                116
=== ======================== ======= ============ ================ ======== ========

The M01 row is the redrawn row of section 5, run by ``scripts/mutants.sh``
alone (``MUTANT_ONLY=M01 MUTANT_JOBS=1``) on one core of a loaded machine at
271ae56, and its status and time are of that run. The model comparison of the
testbench failed in 4 of the 16 cases on each of the three builds.

Every row is killed, proved equivalent or one of the two waivers of section
4. The longest row is the proof of M28 (836 s). The ``unit-pfq`` rows take
44 to 82 s in the CI run, since the testbench of ``wry_pfq`` builds in about
30 s there. Rows M32 to M35 took 382 s together on one core. Earlier runs of
the same rows M32 and M33, on the same busy machine, took 142 and 126 s. M34
stopped at the design assertion ``xpfq_push_in_order`` before the testbench
reported a difference. The testbench
caught the other three in record 5 of ``obs_pf``, where its model expected no
line for M32, which also fails ``recent_no_duplicate_xlat``, and a translation
line dropped as flushed for M33 and as stale for M35.
