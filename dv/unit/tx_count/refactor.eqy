# Equivalence of the top level before and after the counting moved into gsl_tx_count
# Every other unit is a black box, matched by instance name, so eqy compares its inputs and
# takes its outputs as equal. The counting unit is flattened into the new top level and its
# registers are matched to those of the old one by name.
#
# Prepare the old design from the repository root, then run:
#   mkdir -p build/eqy/gold && git archive 80f20b0 rtl | tar -x -C build/eqy/gold
#   sed 's#^rtl/#build/eqy/gold/rtl/#' build/eqy/gold/rtl/gsl.f > build/eqy/gold/gsl.f
#   eqy -f -d build/eqy/run dv/unit/tx_count/refactor.eqy
[gold]
read_slang -f build/eqy/gold/gsl.f -f rtl/macros.f -D SYNTHESIS --top gsl_top --blackboxed-module gsl_regs --blackboxed-module gsl_lane --blackboxed-module gsl_ml_tx --blackboxed-module gsl_ml_rx --blackboxed-module gsl_framer --blackboxed-module gsl_deframer --blackboxed-module gsl_retry_rx --blackboxed-module gsl_retry_tx --blackboxed-module gsl_link_ctrl --blackboxed-module gsl_mac --blackboxed-module gsl_vc_tx_bank --blackboxed-module gsl_vc_rx_bank --blackboxed-module gsl_bc
prep -top gsl_top

[gate]
read_slang -f rtl/gsl.f -f rtl/macros.f -D SYNTHESIS --top gsl_top --blackboxed-module gsl_regs --blackboxed-module gsl_lane --blackboxed-module gsl_ml_tx --blackboxed-module gsl_ml_rx --blackboxed-module gsl_framer --blackboxed-module gsl_deframer --blackboxed-module gsl_retry_rx --blackboxed-module gsl_retry_tx --blackboxed-module gsl_link_ctrl --blackboxed-module gsl_mac --blackboxed-module gsl_vc_tx_bank --blackboxed-module gsl_vc_rx_bank --blackboxed-module gsl_bc
prep -top gsl_top
flatten
# Hide the port and event wires of the flattened unit, which alias matched nets
rename -hide w:u_tx_count.i_* w:u_tx_count.o_* w:tx_vc_frame w:tx_bc_frame w:tx_resent w:tx_retry
opt_clean

[match gsl_top]
# Match by name first, then the unit's own nets to the old top-level nets
final-gold-match *
gold-match * u_tx_count.\1

[collect *]
join *

[strategy sat]
use sat
depth 5
