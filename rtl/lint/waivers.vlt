`verilator_config
// Each waiver names the file and the reason.
// Assertions sample rst_ni in their disable condition while the flops use it
// as an asynchronous reset; only the flops' use reaches hardware.
lint_off -rule SYNCASYNCNET
// The packages hold constants for every unit and both builds, so a build
// leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*aln_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*aln_csr_pkg.sv"
