`verilator_config
// Waivers for testbench code. Every line names files under dv/, so a warning
// in rtl/ that a testbench reaches is never waived here.

// Testbench arithmetic
// Counters, cycle numbers, loop indices and random values are int or longint,
// and they meet the narrower fields of the design types in both directions.
lint_off -rule WIDTHEXPAND -file "*dv/unit/*"
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"

// Values read in part
// Checkers compare only the fields of a flit or struct that they predict, and
// helpers take int arguments that carry a narrower field. A signal that is not
// read at all is still reported.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/*" -match "*Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*" -match "*Bits of *"

// Testbench processes
// Drivers, models and checkers keep their state in blocking assignments within
// a clocked process. The state is read in the same process or at the other
// clock edge, and counters start from the value in their declaration.
lint_off -rule BLKSEQ -file "*dv/unit/*"
lint_off -rule BLKSEQ -file "*dv/tb/*"
lint_off -rule PROCASSINIT -file "*dv/unit/*"
lint_off -rule PROCASSINIT -file "*dv/tb/*"

// Shared pass count
// The result checker and the operand store checker both count into passed at
// the rising edge. Each increment is one blocking step, so none is lost.
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/atomic/tb_atomic.sv" -match "*'passed'*"

// Model packages
// The package of a unit's reference model also holds the model's classes.
lint_off -rule DECLFILENAME -file "*dv/unit/ingress/ingress_model_pkg.sv"
lint_off -rule DECLFILENAME -file "*dv/unit/sf/sf_model_pkg.sv"

// Discarded answers
// Filter cases discard the answer that lookup_now and update_now return once
// they have checked it against the model, and the decoded word where only the
// status of sf_code::decode counts.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/sf/tb_sf*" -match "*Function variable is not used*"

// Shadow register names
// The shadow fields of the error log take the names of the header bits they
// model, in lower case.
lint_off -rule SIMILARNAME -file "*dv/unit/regs/tb_regs.sv"

// Backdoor writes
// The register testbench presets a flow counter near its top to test the wrap,
// and the filter testbench flips RAM bits through the wrapper's test hook. The
// second writer of each is in the testbench, and only those are waived.
lint_off -rule MULTIDRIVEN -file "*" -match "*'flow_count_r'*dv/unit/regs/tb_regs.sv:*Location of other write*"
lint_off -rule MULTIDRIVEN -file "*" -match "*'storage'*dv/unit/sf/tb_sf.sv:*Location of other write*"
