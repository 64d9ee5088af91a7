# The scoreboard never lets an instruction issue across a pending RAW, WAW or WAR:
# I-buffer, scoreboard, ready flops and the select and issue stages of two
# warps, four release ports, random releases,
# warp restarts and fetch writes. Bounded model check to depth 16.
[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --top oc_scoreboard_fv oc_pkg.sv oc_ibuffer.sv oc_scoreboard.sv oc_scoreboard_fv_pkg.sv oc_scoreboard_fv.sv
prep -top oc_scoreboard_fv

[files]
../../../rtl/pkg/oc_pkg.sv
../../../rtl/issue/oc_ibuffer.sv
../../../rtl/issue/oc_scoreboard.sv
oc_scoreboard_fv_pkg.sv
oc_scoreboard_fv.sv
