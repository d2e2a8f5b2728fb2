// undriven nets, which Yosys cannot report once read_slang has tied them to x
-Wunassigned-variable
-Wundriven-port
