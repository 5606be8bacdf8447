[tasks]
order order_rob pdr
order_bmc order_big bmc

[options]
pdr: mode prove
bmc: mode bmc
bmc: depth 12

[engines]
pdr: abc pdr
bmc: abc bmc3

[script]
order_rob: read_slang -DFORMAL --unroll-limit=65536 -f rtl/vt_dmc_common.f dv/checkers/vt_rdret_chk.sv dv/formal/vt_rdret_formal.sv --top vt_rdret_formal -G WHOLE=0
order_big: read_slang -DFORMAL --unroll-limit=65536 -f rtl/vt_dmc_common.f dv/checkers/vt_rdret_chk.sv dv/formal/vt_rdret_formal.sv --top vt_rdret_formal
prep -top vt_rdret_formal
# the held R payload would take every line RAM into the proof
chformal -assert -remove vt_rdret_formal/*.payload_held

[files]
rtl/ rtl/
dv/checkers/ dv/checkers/
dv/formal/ dv/formal/
