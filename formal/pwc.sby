[tasks]
node
gnode
leaf

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
node: read_slang -D BSW_CHECK_MATCH --allow-use-before-declare -I . -G PWC_ENTRIES=4 --top bsw_pwc_node \
gnode: read_slang -D BSW_CHECK_MATCH --allow-use-before-declare -I . -G PWC_ENTRIES=4 -G GSTAGE=1 --top bsw_pwc_node \
node: bsw_pwc_pick.v bsw_pwc_node.v bsw_formal_pwc_node.sv bsw_formal_bind_pwc_node.sv
gnode: bsw_pwc_pick.v bsw_pwc_node.v bsw_formal_pwc_node.sv bsw_formal_bind_pwc_node.sv
leaf: read_slang -D BSW_CHECK_MATCH --allow-use-before-declare -I . -G PWC_ENTRIES=4 --top bsw_pwc_leaf \
leaf: bsw_pwc_pick.v bsw_pwc_leaf.v bsw_formal_pwc_leaf.sv bsw_formal_bind_pwc_leaf.sv
node: prep -top bsw_pwc_node
gnode: prep -top bsw_pwc_node
leaf: prep -top bsw_pwc_leaf
memory_map
opt -fast

[files]
../rtl/include/bsw_defs.vh
../rtl/include/bsw_walk.vh
../rtl/pwc/bsw_pwc_pick.v
../rtl/pwc/bsw_pwc_node.v
../rtl/pwc/bsw_pwc_leaf.v
../rtl/formal/bsw_formal_pwc_node.sv
../rtl/formal/bsw_formal_bind_pwc_node.sv
../rtl/formal/bsw_formal_pwc_leaf.sv
../rtl/formal/bsw_formal_bind_pwc_leaf.sv
