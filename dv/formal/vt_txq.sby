[tasks]
order order_small pdr
order_3lines order_3lines pdr
order_bmc order_big bmc

[options]
pdr: mode prove
bmc: mode bmc
bmc: depth 11

[engines]
pdr: abc pdr
bmc: abc bmc3

[script]
order_small: read_slang -DFORMAL --unroll-limit=65536 -f rtl/vt_dmc_common.f dv/checkers/vt_txq_chk.sv dv/formal/vt_txq_formal.sv --top vt_txq_formal
order_3lines: read_slang -DFORMAL --unroll-limit=65536 -f rtl/vt_dmc_common.f dv/checkers/vt_txq_chk.sv dv/formal/vt_txq_formal.sv --top vt_txq_formal -G LINES=3
order_big: read_slang -DFORMAL --unroll-limit=65536 -f rtl/vt_dmc_common.f dv/checkers/vt_txq_chk.sv dv/formal/vt_txq_formal.sv --top vt_txq_formal -G RQ_DEPTH=4 -G LINES=3
prep -top vt_txq_formal

[files]
rtl/ rtl/
dv/checkers/ dv/checkers/
dv/formal/ dv/formal/
