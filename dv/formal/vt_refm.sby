[tasks]
gates
debt debt_bound
debt_short debt_bound short
debt_short_bmc debt_bound short
reach short

[options]
gates: mode prove
debt: mode prove
debt_short: mode prove
debt_short_bmc: mode bmc
debt_short_bmc: depth 250
reach: mode cover
reach: depth 120
timeout 1500

[engines]
gates: abc pdr
debt: abc pdr
debt_short: abc pdr
debt_short_bmc: abc bmc3
reach: smtbmc yices

[script]
gates: read_slang -DFORMAL --unroll-limit=65536 -f rtl/vt_dmc_common.f dv/checkers/vt_refm_chk.sv dv/formal/vt_refm_formal.sv --top vt_refm_formal
debt: read_slang -DFORMAL --unroll-limit=65536 -f rtl/vt_dmc_common.f dv/checkers/vt_refm_chk.sv dv/formal/vt_refm_formal.sv --top vt_refm_formal
short: read_slang -DFORMAL --unroll-limit=65536 -f rtl/vt_dmc_common.f dv/checkers/vt_refm_chk.sv dv/formal/vt_refm_formal.sv --top vt_refm_formal -G T_WRP=8 -G T_RP=8 -G T_RFC=16 -G T_RFCSB=16 -G T_RFM=16 -G T_REFI=96 -G T_REFISB=48 -G POSTPONE=1 -G ABO_STUCK=64
prep -top vt_refm_formal
gates: chformal -assert -remove vt_refm_formal/a:src=*vt_refm_chk.sv:87.*
debt_bound: chformal -assert -remove vt_refm_formal/a:src=*vt_refm_chk.sv:89.* vt_refm_formal/a:src=*vt_refm_chk.sv:91.*

[files]
rtl/ rtl/
dv/checkers/ dv/checkers/
dv/formal/ dv/formal/
