[tasks]
depth4
depth3

[options]
mode prove
depth4: depth 4
depth3: depth 4

[engines]
smtbmc bitwuzla

[script]
depth4: read_slang -D SYNTHESIS -G DEPTH=4 --top cnk_fifo_formal cnk_fifo.sv cnk_fifo_formal.sv
depth3: read_slang -D SYNTHESIS -G DEPTH=3 --top cnk_fifo_formal cnk_fifo.sv cnk_fifo_formal.sv
prep -top cnk_fifo_formal

[files]
../../rtl/common/cnk_fifo.sv
cnk_fifo_formal.sv
