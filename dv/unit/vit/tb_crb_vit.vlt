`verilator_config

// The checker file holds the unit's checker and its engine checker, both
// bound from there, so the second module cannot match the file name.
lint_off -rule DECLFILENAME -file "*dv/sva/crb_vit_sva.sv"

// The output check reaches back over the unit latency with $past.
lint_off -rule TICKCOUNT -file "*dv/sva/crb_vit_sva.sv"

// rst_n is an asynchronous reset in the unit and the disable iff term of
// the bound checkers, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*dv/unit/vit/tb_crb_vit.sv"
