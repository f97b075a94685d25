// ============================================================================
// tb.vlt  Verilator settings of the top-level testbench
// ============================================================================
`verilator_config

// The design stays in C++ files of its own, which are compiled at -Os while
// the testbench's files are compiled at -O0 (tb_compile.mk).
no_inline -module "nkr_top"
