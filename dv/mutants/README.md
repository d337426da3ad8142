# Mutant table

`mutants.tsv` lists deliberate test bugs: one-line changes to the RTL that a
test must catch. They are never part of the design. `mutants.py run` copies
the tree once per row, applies the change to the copy and runs the row's test
there, and the RTL in `rtl/` is never edited.

The first 30 rows were drawn once with `shuf` (`mutants.py draw`, half of them from
control logic) and the table was committed before the first run. M02 and M23
have left it since, because RTL edits removed their lines, and a later draw
added M31 and M32 so that the table again holds 30 rows. M07 left when the
egress page chains moved into their own part, and M33 replaced it, drawn from
the same unit with `mutants.py draw --unit jmd_egress --count 1`. M16 left
when the survivor ranks of jmd_soft moved into jmd_soft_sort.

The a priori input added M34 to M41, drawn with `--file` from its new and
changed files and committed before their first run. Two come from the control
parts of jmd_apri (jmd_apri, jmd_apri_rx, jmd_apri_credit and jmd_apri_chain)
and two from its datapath parts (jmd_apri_write, jmd_apri_read and
jmd_apri_delay). Two come from jmd_soft_prior and jmd_soft_sort, one from
jmd_sched_apri and one from jmd_jobq, jmd_jobq_ctx, jmd_csr and jmd_ctx, so
four of the eight are control rows. For example, the last one was drawn with

```
python3 dv/mutants/mutants.py draw --count 1 --file rtl/jmd_jobq.sv \
    --file rtl/jmd_jobq_ctx.sv --file rtl/jmd_csr.sv --file rtl/jmd_ctx.sv
```

The table now holds 37 rows. A row leaves
the table only when it no longer builds or its line is gone, and its reason is
then written below the header as a line starting with `# Left the table:`. A
new draw only adds rows. When an RTL edit moves a line, the
runner finds it by its old text, which must then match exactly one line of the
file, and `mutants.py record` writes the new line number into the table.

## Running

```
make mutants                # every row, as many at a time as there are cores
make mutants JOBS=3         # at most three at a time
python3 dv/mutants/mutants.py run --build build M18 M24
```

The whole table took 13 min (776 s) with `make mutants JOBS=3` on an
eight-core machine shared with layout runs.

Each test first runs once on the unmodified tree (`build/mutants/reference`).
`test-apri` builds its testbench four times (both builds, several delays), and
a row of it is judged on the logs of the builds that ran before the first
failure.
A mutant counts only against a test that passes there. The mutant builds reuse
the reference build's Verilator runtime objects and compile the model at `-O1`
(initialization code at `-O0`), as the top-level harness does.

| column | content |
| --- | --- |
| `test` | `make test-<test>` in the copy, or one of the checks below |
| `result` | `killed`, `equivalent`, `waived` or `survived`, from the last recorded run |
| `killed_by` | `assertion` (an SVA in the RTL fired), `watchdog` (the testbench's cycle limit), `mismatch` (any other testbench check), `proof` or `netlist difference` |
| `waiver` | why a row may survive. A reason that starts with `equivalent:` marks a row whose check proves it equivalent, and any other reason marks a waived row |

A row is killed when its test ran and failed on an assertion, a watchdog or a
check. A build error, a wall-clock time-out (`--timeout`, 900 s per run) or a
failure without any of those is no kill. The target fails on every row whose
result is not the expected one (killed, or survived for a row with a waiver),
and when more than two rows are waived without being equivalent.

Four kinds of check serve rows that no testbench of the design can kill:

| test | check |
| --- | --- |
| `equiv_<unit>` | `dv/mutants/equiv_<unit>.sv` simulates the original module beside the mutant copy (renamed `<module>_mutant`) for every root `jmd_rsqrt` can give, and fails on any difference |
| `sby:<name>` | SymbiYosys proves the assertions of `dv/mutants/<name>.sv` by k-induction on the mutant copy, in the full and the reduced build, and must reach its cover statements, which show that the asserted case occurs |
| `netlist:<modules>` | Yosys elaborates each module from the original and the mutant copy in the full and the reduced build, and the netlists must be the same |
| `netlist-macro:<modules>` | the same comparison with `JMD_ASAP7` defined and the macros of `rtl/asap7/asap7_models.f` read as black boxes, as synthesis sees them, and it fails when a listed module holds no macro in the original |

Synthesis defines `JMD_ASAP7`, and with it jmd_ram_sp and jmd_ram_1r1w map
every array over 4,096 bits onto macros. A netlist of that configuration
names the macro kind of every tile, which `netlist:` never sees. M28,
for example, could only change the macro kind that jmd_ram_1r1w picks,
and its check reads jmd_jobq, jmd_apri and jmd_egress, which hold every
jmd_ram_1r1w of the design. The two RAM wrappers are the only RTL files
that read `JMD_ASAP7`. The modules of the `equiv_` and `sby:` checks hold
neither wrapper, so those checks read the shipped file lists alone and
hold in either configuration. Every testbench row runs a unit testbench,
which builds the wrappers as flop arrays. No row runs a top-level test,
whose harness builds them on the macro models.

Results of the last run are in `build/mutants/results.tsv`, with the seconds
each row took. `python3 dv/mutants/mutants.py record --build build` copies
them and any moved line numbers into the table.
