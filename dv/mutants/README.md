# Mutants

Every row of `mutants.tsv` is a one-line fault in the RTL: the file and line, the old and the new
text, and the test of `dv/tests.list` that must catch it. `draw.py` draws the lines with `shuf` and
appends rows, so later draws only add to the table. `make mutants` runs `run.py`, which first checks
that each catching test passes on the unchanged design, then applies each mutant to its own copy of
`rtl/` and runs the test there.

## Results

| Result | Meaning | Fails `make mutants` |
|---|---|---|
| `KILLED` | the test failed on the mutant | no |
| `EQUIVALENT` | the test passed, the mutant's equivalence proof passed and its planted fault was caught | no |
| `SURVIVED` | the test passed and nothing else accounts for the mutant | yes, unless waived |
| `TIMEOUT`, `NOBUILD`, `GONE` | the test did not finish, did not build, or the line no longer reads as the table says | yes, a timeout unless waived |

A survivor gets a new test, or a proof that no test can kill it. At most two rows may instead be
waived in `waivers.list`, each with its reason.

## Equivalence proofs

`equivalent.list` names, for a mutant, a SymbiYosys file under `formal/mutants/<id>/` and the
argument in one line. The miter in that folder instantiates the unit as it is and the mutated copy
side by side, with shared inputs, starts both in reset and asserts that every output is equal.
Assertions that every register is equal, apart from the mutated one, make the k-induction step
hold. `prove.py` applies the mutant to a copy under the build folder exactly as `run.py` does, gives
every module of the `.sby` file's `mutant/` sources a `_mutant` suffix, and runs the proof.

Each proof also has a planted fault in `formal/mutants/faults.tsv`, a second change beside the
mutant that does reach the outputs. `prove.py --faults` runs the miter on it as a bounded check
from reset, without the register assertions, and expects a counterexample at the given depth. This
shows that the output comparison can fail.

You can run the proofs alone:

```
python3 dv/mutants/prove.py --faults          # every proof and its planted fault
python3 dv/mutants/prove.py M009 --out build/x
```

`make mutants` runs every proof and fault beside the tests. A mutant with a proof counts as
`EQUIVALENT` only when its test passed, its proof passed and its fault was caught. A proof that
fails, stops with an error or is not decided fails the target.
