[tasks]
main
pulse

[options]
mode prove
main: depth 12
pulse: depth 12
timeout 600

[engines]
main: smtbmc yices
pulse: smtbmc yices

[script]
main: read_slang cgf_rst_sync.v cgf_sync.v cgf_csr_rst.v cgf_csr.v cgf_csr_fv.sv --top cgf_csr_fv
pulse: read_slang -D FV_PULSE cgf_rst_sync.v cgf_sync.v cgf_csr_rst.v cgf_csr.v cgf_csr_fv.sv --top cgf_csr_fv
prep -top cgf_csr_fv

[files]
rtl/lib/cgf_rst_sync.v
rtl/lib/cgf_sync.v
rtl/csr/cgf_csr_rst.v
rtl/csr/cgf_csr.v
dv/formal/csr/cgf_csr_fv.sv
