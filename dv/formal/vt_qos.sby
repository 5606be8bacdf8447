[tasks]
starvation starvation_bound nolat pdr
starvation_lat starvation_bound lat pdr
starvation_bmc starvation_bound nolat bmc
starvation_lat_bmc starvation_bound lat bmc
wait_bmc starvation_bound nolat bmc
admission nolat bmc

[options]
pdr: mode prove
bmc: mode bmc
starvation_bmc: depth 40
starvation_lat_bmc: depth 40
wait_bmc: depth 40
admission: depth 20
pdr: timeout 600
bmc: timeout 1200

[engines]
pdr: abc pdr
bmc: abc bmc3

[script]
nolat: read_slang -DFORMAL --unroll-limit=65536 -f rtl/vt_dmc_common.f dv/checkers/vt_qos_chk.sv dv/formal/vt_qos_formal.sv --top vt_qos_formal
lat: read_slang -DFORMAL --unroll-limit=65536 -f rtl/vt_dmc_common.f dv/checkers/vt_qos_chk.sv dv/formal/vt_qos_formal.sv --top vt_qos_formal -G LAT_PORT=0
prep -top vt_qos_formal
# the admission checks at the top of the checker are left to their own task
starvation_bound: chformal -assert -remove vt_qos_formal/*.u_qos_chk.f_*
# the wait bounds alone, without the room lemmas
wait_bmc: chformal -assert -remove vt_qos_formal/*.f_room_*
admission: chformal -assert -remove vt_qos_formal/*.g_wait*

[files]
rtl/ rtl/
dv/checkers/ dv/checkers/
dv/formal/ dv/formal/
