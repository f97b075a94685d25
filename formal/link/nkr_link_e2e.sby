# ============================================================================
# nkr_link_e2e.sby  Bounded proof of tree port frame delivery
# ============================================================================
# Two ports joined by faulty lines, built with the sizes and timers of
# nkr_link_defs_small.vh, parity in place of the CRC and a RAM wrapper that
# keeps the two tracked data bits. Bounded at 89 cycles from reset, which
# takes about 40 minutes on a loaded machine. The first session is up from
# about cycle 64 and the first beat is delivered from about cycle 81. Run from
# this folder with the work folder outside the repository, e.g.
#   sby -f nkr_link_e2e.sby -d ../../build/formal/link_e2e

[options]
mode bmc
depth 89
multiclock off

[engines]
abc bmc3

[script]
read_slang -I . nkr_link_crc_tree_parity.sv nkr_link_crc_step_parity.sv nkr_link_txq.v nkr_link_rxq.v nkr_link_rx.v nkr_link_tx.v nkr_link_ctl.v nkr_link_port.v nkr_ram_1r1w_keep.sv nkr_link_e2e_fv.sv --top nkr_link_e2e_fv
prep -top nkr_link_e2e_fv

[files]
nkr_link_defs.vh nkr_link_defs_small.vh
nkr_link_crc_tree_parity.sv
nkr_link_crc_step_parity.sv
../../rtl/link/nkr_link_txq.v
../../rtl/link/nkr_link_rxq.v
../../rtl/link/nkr_link_rx.v
../../rtl/link/nkr_link_tx.v
../../rtl/link/nkr_link_ctl.v
../../rtl/link/nkr_link_port.v
nkr_ram_1r1w_keep.sv
nkr_link_e2e_fv.sv
