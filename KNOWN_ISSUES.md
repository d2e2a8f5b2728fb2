# Known issues

Each line is a failing test, a missed or unmeasured target, a feature not
yet built, or a weakness found by review, with its reason.

- SR-1 record detail: `top_review.quiesce_loss_during_repair_shift` fails. A quiesce loss during the soft-repair chain shift of an on-line MBIST gives the expected status, cause and run count and a safe partition sequence, but the record detail is zero where the specification keeps the first failing read of an aborted march run. The scheduler ends a retry that cannot start with a zero detail, and the two rules meet in this case; the specification has to settle which one applies.
- Slow tests outside `make test`: `top_fallback` (DR-1, about 13 minutes) and `top_review` (second-review cases, DR-2, DR-9 and DR-10, about 16 minutes) run only with `make test-slow`, because they would take the CI test stage far past its ten-minute aim. CI does not run them.
- Coverage target: `make coverage` (90% of lines and branches and the test plan's cover points) is not built yet.
- Undriven nets: Yosys `read_slang` ties undriven nets to x, so `make elab` cannot see them. They are caught by `make lint` (Verilator UNDRIVEN and the slang checks in `rtl/lint/slang.f`).
- Formal depth: the whole-scheduler proof is bounded at 15 cycles from reset, so retries (first at cycle 16) are covered by simulation only. The pop path of the result queue through `mbst_regs` and the session sequencing of `mbst_part` are not proved. The capture channel is proved at a small timeout.
- Oscillator after a lock timeout: when only the oscillator unit waits for the PLL and lock times out, `mbst_osc` sees no event and its run ends only by its watchdog.
- Repair throughput: the fault CAM takes 3 + (failing bits) cycles per failing word plus its handshake, so a heavily failing macro stalls the march engine. Fault-free marches are not affected.
- Trace mode is built and tested at unit level and by the fallback trace at the top, but has no reference-model prediction; the top-level expectation of a trace is written in the environment.
- Top-level simulation speed is about 1,000 to 3,000 cycles per second, which limits how many full-size macros the top-level tests can march.
- Timing of `mbst_bira`: `make synth` gives -1,871.8 ps of setup slack before placement, on the path from the fuse word register through the CRC check into the fuse program state (about 4.4 ns) and from the spare allocation into the engines' new-column registers (about 4.1 ns). Both need another pipeline stage. Every other unit has positive slack.
- Scan fault coverage of `mbst_sched`: `make fault-coverage` measures 81.33% against the 90% target (`mbst_march` reaches 95.58%). Most undetected faults lie on the dispatch path, which needs all 35 lock, clock-select and quiesce event inputs low at once, a state random patterns almost never give.
- Layout: `make pnr` has been run on `mbst_fault` and `mbst_osc` only (both routed, no DRC violation, positive setup and hold slack at both corners). The other nine units have not been laid out, and the gate-level check of the synthesized netlist in Icarus has not been built.
- eqy proofs of the equivalent mutants (m04, m13, m19, m24, configs in `formal/eqy/`) were run when the rows were settled; CI does not rerun them.
