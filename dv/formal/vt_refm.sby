[tasks]
gates kind
window kind
debt induct
debt_postpone2 induct
debt_postpone_all induct
safe bmc
safe_two_ranks bmc

[options]
kind: mode prove
kind: depth 8
induct: mode prove
induct: depth 70
bmc: mode bmc
safe: depth 120
safe_two_ranks: depth 50

[engines]
kind: smtbmc yices
induct: smtbmc yices
bmc: abc scorr; dc2; bmc3

[script]
window: read_slang -DFORMAL --unroll-limit=65536 -f dv/formal/vt_refm.f --top vt_refm_formal -G NUM_RANKS=2 -G CADENCE_RFM=1 -G T_WRP=8 -G T_RP=8 -G T_RFC=8 -G T_RFCSB=8 -G T_RFM=640 -G T_REFI=64 -G T_REFISB=64 -G POSTPONE_MIN=1 -G POSTPONE_MAX=15 -G PULLIN=2 -G ABO_DRAIN=5 -G ABO_STUCK=8
gates: read_slang -DFORMAL --unroll-limit=65536 -f dv/formal/vt_refm.f --top vt_refm_formal -G T_WRP=8 -G T_RP=8 -G T_RFC=8 -G T_RFCSB=8 -G T_RFM=8 -G T_REFI=64 -G T_REFISB=64 -G POSTPONE_MIN=1 -G POSTPONE_MAX=15 -G PULLIN=2 -G ABO_DRAIN=5 -G ABO_STUCK=8
debt: read_slang -DFORMAL --unroll-limit=65536 -f dv/formal/vt_refm.f --top vt_refm_formal -G T_WRP=8 -G T_RP=8 -G T_RFC=8 -G T_RFCSB=8 -G T_RFM=8 -G T_REFI=64 -G T_REFISB=64 -G POSTPONE_MIN=1 -G POSTPONE_MAX=1 -G PULLIN=2 -G ABO_DRAIN=5 -G ABO_STUCK=8 -G DEVICE_TIMING=0
debt_postpone2: read_slang -DFORMAL --unroll-limit=65536 -f dv/formal/vt_refm.f --top vt_refm_formal -G T_WRP=8 -G T_RP=8 -G T_RFC=8 -G T_RFCSB=8 -G T_RFM=8 -G T_REFI=64 -G T_REFISB=64 -G POSTPONE_MIN=2 -G POSTPONE_MAX=2 -G PULLIN=2 -G ABO_DRAIN=5 -G ABO_STUCK=8 -G DEVICE_TIMING=0
debt_postpone_all: read_slang -DFORMAL --unroll-limit=65536 -f dv/formal/vt_refm.f --top vt_refm_formal -G T_WRP=8 -G T_RP=8 -G T_RFC=8 -G T_RFCSB=8 -G T_RFM=8 -G T_REFI=64 -G T_REFISB=64 -G POSTPONE_MIN=1 -G POSTPONE_MAX=15 -G PULLIN=2 -G ABO_DRAIN=5 -G ABO_STUCK=8 -G DEVICE_TIMING=0
safe: read_slang -DFORMAL --unroll-limit=65536 -f dv/formal/vt_refm.f --top vt_refm_formal -G T_WRP=8 -G T_RP=8 -G T_RFC=8 -G T_RFCSB=8 -G T_RFM=8 -G T_REFI=80 -G T_REFISB=80 -G POSTPONE_MIN=1 -G POSTPONE_MAX=2 -G PULLIN=2 -G ABO_DRAIN=5 -G ABO_STUCK=8 -G TIMING_SAFE=1 -G SAFE_LEAD=4 -G SAFE_REF_OFFSET=56 -G SAFE_REF_LEN=24 -G SAFE_RFM_OFFSET=16 -G SAFE_RFM_LEN=32 -G CADENCE=80
safe_two_ranks: read_slang -DFORMAL --unroll-limit=65536 -f dv/formal/vt_refm.f --top vt_refm_formal -G NUM_RANKS=2 -G T_WRP=8 -G T_RP=8 -G T_RFC=8 -G T_RFCSB=8 -G T_RFM=8 -G T_REFI=80 -G T_REFISB=80 -G POSTPONE_MIN=1 -G POSTPONE_MAX=2 -G PULLIN=2 -G ABO_DRAIN=5 -G ABO_STUCK=8 -G TIMING_SAFE=1 -G SAFE_LEAD=4 -G SAFE_REF_OFFSET=56 -G SAFE_REF_LEN=24 -G SAFE_RFM_OFFSET=16 -G SAFE_RFM_LEN=32 -G CADENCE=80
prep -top vt_refm_formal
kind: chformal -assert -remove vt_refm_formal/*.f_debt_bound

[files]
rtl/ rtl/
dv/checkers/ dv/checkers/
dv/formal/ dv/formal/
