[tasks]
match

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D BSW_CHECK_MATCH -D BSW_CHECK_STRENGTHEN --allow-use-before-declare -I . -G L2_CAM=4 --top bsw_l2_cam \
  bsw_l2_cam.v bsw_formal_l2_cam.sv bsw_formal_bind_l2_cam.sv
prep -top bsw_l2_cam
memory_map
opt -fast

[files]
../rtl/include/bsw_defs.vh
../rtl/include/bsw_l2.vh
../rtl/l2/bsw_l2_cam.v
../rtl/formal/bsw_formal_l2_cam.sv
../rtl/formal/bsw_formal_bind_l2_cam.sv
