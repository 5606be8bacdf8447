[tasks]
starvation
starvation_lat
starvation_interval1
starvation_lat_interval1
starvation_interval_writes

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
starvation: read_slang -DFORMAL --unroll-limit=65536 -f rtl/vt_dmc_common.f dv/checkers/vt_qos_chk.sv dv/formal/vt_qos_formal.sv --top vt_qos_formal -G SCRUB_INTERVAL=2 -G LAT_WRITES=0
starvation_lat: read_slang -DFORMAL --unroll-limit=65536 -f rtl/vt_dmc_common.f dv/checkers/vt_qos_chk.sv dv/formal/vt_qos_formal.sv --top vt_qos_formal -G SCRUB_INTERVAL=2
starvation_interval1: read_slang -DFORMAL --unroll-limit=65536 -f rtl/vt_dmc_common.f dv/checkers/vt_qos_chk.sv dv/formal/vt_qos_formal.sv --top vt_qos_formal -G SCRUB_INTERVAL=1 -G LAT_WRITES=0
starvation_lat_interval1: read_slang -DFORMAL --unroll-limit=65536 -f rtl/vt_dmc_common.f dv/checkers/vt_qos_chk.sv dv/formal/vt_qos_formal.sv --top vt_qos_formal -G SCRUB_INTERVAL=1
starvation_interval_writes: read_slang -DFORMAL --unroll-limit=65536 -f rtl/vt_dmc_common.f dv/checkers/vt_qos_chk.sv dv/formal/vt_qos_formal.sv --top vt_qos_formal -G SCRUB_INTERVAL=0
prep -top vt_qos_formal

[files]
rtl/ rtl/
dv/checkers/ dv/checkers/
dv/formal/ dv/formal/
