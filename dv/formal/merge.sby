[tasks]
n2_keep4
n4_keep8
n4_keep4
n8_keep8
n8_keep16
n16_keep16

[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
n2_keep4: read_slang -D SYNTHESIS -G N=2 -G KEEP=4 -G LAYER_BASE=0 -G REG_LAST=0 --top merge_props jmd_merge_cell.sv jmd_bitonic_merge.sv merge_props.sv
n4_keep8: read_slang -D SYNTHESIS -G N=4 -G KEEP=8 -G LAYER_BASE=2 -G REG_LAST=1 --top merge_props jmd_merge_cell.sv jmd_bitonic_merge.sv merge_props.sv
n4_keep4: read_slang -D SYNTHESIS -G N=4 -G KEEP=4 -G LAYER_BASE=0 -G REG_LAST=1 --top merge_props jmd_merge_cell.sv jmd_bitonic_merge.sv merge_props.sv
n8_keep8: read_slang -D SYNTHESIS -G N=8 -G KEEP=8 -G KEY_W=4 -G WIDTH=5 -G LAYER_BASE=0 -G REG_LAST=1 --top merge_props jmd_merge_cell.sv jmd_bitonic_merge.sv merge_props.sv
n8_keep16: read_slang -D SYNTHESIS -G N=8 -G KEEP=16 -G KEY_W=4 -G WIDTH=5 -G LAYER_BASE=0 -G REG_LAST=0 --top merge_props jmd_merge_cell.sv jmd_bitonic_merge.sv merge_props.sv
n16_keep16: read_slang -D SYNTHESIS -G N=16 -G KEEP=16 -G KEY_W=5 -G WIDTH=6 -G LAYER_BASE=4 -G REG_LAST=1 --top merge_props jmd_merge_cell.sv jmd_bitonic_merge.sv merge_props.sv
prep -top merge_props

[files]
rtl/jmd_merge_cell.sv
rtl/jmd_bitonic_merge.sv
dv/formal/merge_props.sv
