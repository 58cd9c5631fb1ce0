`verilator_config
// Waivers for testbench code. Every line names files under dv/, except the
// backdoor writes below, which Verilator reports on the RTL line and which
// match only where the other writer is the testbench line named. A warning in
// rtl/ that a testbench reaches is otherwise never waived here.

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

// Shared counters and queues
// Checkers that run at the rising edge count into one variable, or push and
// pop one queue, from separate processes. Each update is one blocking step, so
// none is lost, and an entry pushed in the same cycle is at most popped a
// cycle later.
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/atomic/tb_atomic.sv" -match "*'passed'*"
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/memport_axi/tb_memport_axi.sv" -match "*'outstanding'*"
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/memport_axi/tb_memport_axi.sv" -match "*'done_count'*"
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/memport_axi/tb_memport_axi.sv" -match "*'check_sends'*"

// Packages with classes
// The package of a reference model or of the top-level testbench also holds
// its classes.
lint_off -rule DECLFILENAME -file "*dv/unit/ingress/ingress_model_pkg.sv"
lint_off -rule DECLFILENAME -file "*dv/unit/sf/sf_model_pkg.sv"
lint_off -rule DECLFILENAME -file "*dv/tb/tb_pkg.sv"

// Discarded answers
// Filter cases discard the answer that lookup_now and update_now return once
// they have checked it against the model, and the decoded word where only the
// status of sf_code::decode counts.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/sf/tb_sf*" -match "*Function variable is not used*"

// Atomic write mask
// The reference's write mask is not needed, because the line after an atomic
// is compared whole.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/databuf/tb_databuf.sv" -match "*'write_mask'*"

// Shadow register names
// The shadow fields of the error log take the names of the header bits they
// model, in lower case.
lint_off -rule SIMILARNAME -file "*dv/unit/regs/tb_regs.sv"

// Backdoor writes
// The register testbench presets a flow counter near its top to test the wrap,
// and the filter and top-level testbenches flip RAM bits through the wrapper's
// test hook. The warning is placed on the RTL line, so these match on the
// second writer, which must be the testbench line named.
lint_off -rule MULTIDRIVEN -file "*" -match "*'flow_count_r'*dv/unit/regs/tb_regs.sv:*Location of other write*"
lint_off -rule MULTIDRIVEN -file "*" -match "*'storage'*dv/unit/sf/tb_sf.sv:*Location of other write*"
lint_off -rule MULTIDRIVEN -file "*" -match "*'storage'*dv/tb/tb_top.sv:*Location of other write*"

// Members reached through handles
// Tests and checkers read the members of the top-level classes and the
// interface through handles (env.sb.ack_cycle, vif.irq), and set a few the
// same way (env.axi.hold_w, env.mesh.withhold[c]). Verilator does not follow
// these, so it reports them as unused or undriven. Each one reported has a
// reader or a writer elsewhere.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_traffic.svh" -match "*Signal is not used*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_sb.svh" -match "*Signal is not used*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_rn.svh" -match "*Signal is not used*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_env.svh" -match "*Signal is not used*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_env.svh" -match "*not driven, nor used: 'apb_start_in_reset'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_axi_mem.svh" -match "*Signal is not used*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_if.sv" -match "*Signal is not used*"
lint_off -rule UNDRIVEN -file "*dv/tb/tb_axi_mem.svh" -match "*'hold_w'*"
lint_off -rule UNDRIVEN -file "*dv/tb/tb_env.svh" -match "*'reset_on_input'*"
lint_off -rule UNDRIVEN -file "*dv/tb/tb_mesh.svh" -match "*'withhold'*"
lint_off -rule UNDRIVEN -file "*dv/tb/tb_mesh.svh" -match "*'withhold_percent'*"
lint_off -rule UNDRIVEN -file "*dv/tb/tb_rn.svh" -match "*'operand_extra_src'*"
lint_off -rule UNDRIVEN -file "*dv/tb/tb_rn.svh" -match "*'snoop_stray_src'*"

// Outputs the tests do not need
// Tests discard some outputs of the reference model's calls and of their own
// helpers (the read data of an APB write, the fields of a filter line).
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_tests*" -match "*Function variable is not used*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_top.sv" -match "*Function variable is not used*"

// Covergroups
// Each covergroup is expanded by Verilator into members of its own that
// nothing in the testbench reads, and the arguments of each sample function
// take the names of the signals they sample.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_cover.sv" -match "*'__Vint'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_cover.sv" -match "*'option'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_cover.sv" -match "*'type_option'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_cover.sv" -match "*'covered_bins'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_cover.sv" -match "*'total_bins'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_cover.sv" -match "*'name'*"
lint_off -rule VARHIDDEN -file "*dv/tb/tb_cover.sv"

// Constructor arguments
// Constructors take arguments named after the members they set (this.env = env).
lint_off -rule VARHIDDEN -file "*dv/tb/tb_env.svh"
lint_off -rule VARHIDDEN -file "*dv/tb/tb_rn.svh"
lint_off -rule VARHIDDEN -file "*dv/tb/tb_sub.svh"
lint_off -rule VARHIDDEN -file "*dv/tb/tb_tests.svh"

// Outputs left open
// An output connected with an empty () is not needed by that testbench. An
// input left open is still reported, and so is an output left out of the list.
lint_off -rule PINCONNECTEMPTY -file "*dv/unit/*" -match "*empty reference: 'o_*"
lint_off -rule PINCONNECTEMPTY -file "*dv/tb/*" -match "*empty reference: 'o_*"
