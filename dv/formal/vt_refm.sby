[tasks]
gates gates_read pdr
gates_bmc gates_read bmc
debt_short pdr

[options]
pdr: mode prove
pdr: timeout 600
bmc: mode bmc
bmc: depth 100
bmc: timeout 900

[engines]
pdr: abc pdr
bmc: abc bmc3

[script]
gates_read: read_slang -DFORMAL --unroll-limit=65536 -f rtl/vt_dmc_common.f dv/checkers/vt_refm_chk.sv dv/formal/vt_refm_formal.sv --top vt_refm_formal
debt_short: read_slang -DFORMAL --unroll-limit=65536 -f rtl/vt_dmc_common.f dv/checkers/vt_refm_chk.sv dv/formal/vt_refm_formal.sv --top vt_refm_formal -G T_WRP=8 -G T_RP=8 -G T_RFC=16 -G T_RFCSB=16 -G T_RFM=16 -G T_REFI=96 -G T_REFISB=48 -G POSTPONE=1 -G ABO_STUCK=64
prep -top vt_refm_formal
gates_read: chformal -assert -remove vt_refm_formal/a:src=*vt_refm_chk.sv:105.*
debt_short: chformal -assert -remove vt_refm_formal/a:src=*vt_refm_chk.sv:107.* vt_refm_formal/a:src=*vt_refm_chk.sv:109.*

[files]
rtl/ rtl/
dv/checkers/ dv/checkers/
dv/formal/ dv/formal/
