# m04 of the mutant table: the default of the CAM delete mask, keep = '0.
# The mask is read only when compact is set, and both branches that set
# compact assign keep first, so the default never reaches a register.
# Run from the repository root: eqy -f -j 8 -d build/eqy/m04 formal/eqy/m04_bira_cam.eqy

[gold]
read_slang -DSYNTHESIS --top mbst_bira_cam rtl/common/mbst_pkg.sv rtl/bira/mbst_bira_cam.sv
prep -top mbst_bira_cam

[gate]
!python3 formal/eqy/mutant.py m04 build/eqy/gates/m04/mbst_bira_cam.sv
read_slang -DSYNTHESIS --top mbst_bira_cam rtl/common/mbst_pkg.sv build/eqy/gates/m04/mbst_bira_cam.sv
prep -top mbst_bira_cam

# The mask differs where it is not read, so it and the flag that decides
# whether it is read stay inside the partitions of their readers.
[match mbst_bira_cam]
gold-nomatch keep
gate-nomatch keep
gold-nomatch compact
gate-nomatch compact

[strategy sat]
use sat
depth 1
