[options]
mode prove

[engines]
abc pdr

[script]
read_slang tkn_rst_sync.v tkn_rst_sync_formal.sv --top tkn_rst_sync_formal
prep -top tkn_rst_sync_formal

[files]
rtl/common/tkn_rst_sync.v
dv/formal/tkn_rst_sync_formal.sv
