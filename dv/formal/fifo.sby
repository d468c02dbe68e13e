[tasks]
depth4
depth3
depth2
depth1

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang tkn_fifo.v tkn_fifo_formal.sv --top tkn_fifo_formal -G DEPTH=4 -G WIDTH=2
depth3: read_slang tkn_fifo.v tkn_fifo_formal.sv --top tkn_fifo_formal -G DEPTH=3 -G WIDTH=2
depth2: read_slang tkn_fifo.v tkn_fifo_formal.sv --top tkn_fifo_formal -G DEPTH=2 -G WIDTH=2
depth1: read_slang tkn_fifo.v tkn_fifo_formal.sv --top tkn_fifo_formal -G DEPTH=1 -G WIDTH=2
prep -top tkn_fifo_formal
memory_map
setundef -anyseq

[files]
rtl/common/tkn_fifo.v
dv/formal/tkn_fifo_formal.sv
