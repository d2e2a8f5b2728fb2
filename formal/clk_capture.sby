[tasks]
safety handshake
timeout
progress answered
safety_cover handshake reach
progress_cover answered reach

[options]
~reach: mode prove
reach: mode cover
depth 20
timeout 300

[engines]
smtbmc yices

[script]
handshake: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_clk_capture -G TIMEOUT_CYCLES=6 -G CHECK_TIMEOUT=0 mbst_pkg.sv mbst_clk_capture.sv mbst_formal_clk_capture.sv
timeout: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_clk_capture -G TIMEOUT_CYCLES=6 mbst_pkg.sv mbst_clk_capture.sv mbst_formal_clk_capture.sv
answered: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_clk_capture -G TIMEOUT_CYCLES=9 -G DONE_BEHAVES=1 -G DONE_DELAY=3 mbst_pkg.sv mbst_clk_capture.sv mbst_formal_clk_capture.sv
prep -top mbst_formal_clk_capture

[files]
../rtl/common/mbst_pkg.sv
../rtl/clk/mbst_clk_capture.sv
mbst_formal_clk_capture.sv
