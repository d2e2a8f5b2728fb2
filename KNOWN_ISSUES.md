# Known issues

Each line is a failing test, a missed or unmeasured target, a feature not
yet built, or a weakness found by review, with its reason.

- SR-1 record detail: `top_review.quiesce_loss_during_repair_shift` fails. A quiesce loss during the soft-repair chain shift of an on-line MBIST gives the expected status, cause and run count and a safe partition sequence, but the record detail is zero where the specification keeps the first failing read of an aborted march run. The scheduler ends a retry that cannot start with a zero detail, and the two rules meet in this case; the specification has to settle which one applies.
- Slow tests outside `make test`: `top_fallback` (DR-1, about 13 minutes) and `top_review` (second-review cases, DR-2, DR-9 and DR-10, about 16 minutes) run only with `make test-slow`, because they would take the CI test stage far past its ten-minute aim. CI does not run them.
- Coverage target: `make coverage` (90% of lines and branches and the test plan's cover points) is not built yet.
- Layout: `make pnr` has not been run on the full design. See the README for what was run.
- Scan fault-coverage target (kyupy on the netlists of `mbst_march` and `mbst_sched`): see the README for the measured figure; until it is printed there it is unmeasured.
- Undriven nets: Yosys `read_slang` ties undriven nets to x, so `make elab` cannot see them. They are caught by `make lint` (Verilator UNDRIVEN and the slang checks in `rtl/lint/slang.f`).
- Formal depth: the whole-scheduler proof is bounded at 15 cycles from reset, so retries (first at cycle 16) are covered by simulation only. The pop path of the result queue through `mbst_regs` and the session sequencing of `mbst_part` are not proved. The capture channel is proved at a small timeout.
- Oscillator after a lock timeout: when only the oscillator unit waits for the PLL and lock times out, `mbst_osc` sees no event and its run ends only by its watchdog.
- Repair throughput: the fault CAM takes 3 + (failing bits) cycles per failing word plus its handshake, so a heavily failing macro stalls the march engine. Fault-free marches are not affected.
- Trace mode is built and tested at unit level and by the fallback trace at the top, but has no reference-model prediction; the top-level expectation of a trace is written in the environment.
- Top-level simulation speed is about 1,000 to 3,000 cycles per second, which limits how many full-size macros the top-level tests can march.
- Mutants outside CI: the rows of `mbst_bira` (m01 survived), `mbst_resp` (m26 hung the resp unit test until the wall-clock limit, which is no kill, because that testbench has no cycle watchdog) and `mbst_sched` (m29 survived) need a new test or an equivalence proof before those units' shares join CI. The other units' rows are killed or proved equivalent by eqy (m04, m13, m19, m24, configs in `formal/eqy/`), and CI does not rerun the eqy proofs.
