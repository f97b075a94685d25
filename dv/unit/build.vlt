// ============================================================================
// build.vlt  Verilator settings of the unit testbench builds
// ============================================================================
`verilator_config

// Unit builds keep functions and tasks out of line (-fno-inline-funcs in
// build_tb). Inlined at every call, the testbench tasks made up 67 of the
// 96 MB of C++ of the che unit test, whose build then took 185 s of CPU time
// against 53 s out of line. Verilator flags a function out of line that
// reads a variable outside its own scope (IMPURE), because a continuous
// assignment through it would miss that variable. The testbench tasks and
// the checker functions are called only from initial blocks, clocked
// blocks and clocked assertions, so the warning is waived for them.
lint_off -rule IMPURE -file "*dv/unit/*" -match "*"
lint_off -rule IMPURE -file "*dv/checkers/*" -match "*"

// Verilog-2005 functions of the design keep their locals as static
// variables, and a case of constants becomes a table. Both count as outside
// references, and any other outside reference of a design function still
// fails the build.
lint_off -rule IMPURE -file "*rtl/*" -match "*external reference: '*__Vstatic__*"
lint_off -rule IMPURE -file "*rtl/*" -match "*external reference: 'TABLE_*"
