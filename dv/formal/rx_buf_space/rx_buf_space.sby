# ==============================================================================
# rx_buf_space.sby : RX buffer trailer reserve, inductive in six parts
# ==============================================================================
# Each task asserts the invariants of its own part. Those of the other parts
# become assumptions delayed by one clock, so that they hold in every clock
# before the induction step but are not taken for granted in the step itself.

[tasks]
reserve
reader
slot_length
slot_order
slot_reader
slot_closer

[options]
mode prove
depth 1
timeout 400

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL_SPACE ../../rtl/mub_pkg.sv ../../rtl/mub_rx_pkg.sv mub_ram_1r1w.sv ../../rtl/mub_rx_buf.sv formal_rx_buf.sv --top formal_rx_buf
prep -top formal_rx_buf
memory_map
reserve:     select -set others a:space_part a:space_part=reserve %d
reader:      select -set others a:space_part a:space_part=reader %d
slot_length: select -set others a:space_part a:space_part=slot_length %d
slot_order:  select -set others a:space_part a:space_part=slot_order %d
slot_reader: select -set others a:space_part a:space_part=slot_reader %d
slot_closer: select -set others a:space_part a:space_part=slot_closer %d
chformal -assert -delay 1 @others
chformal -assert -assert2assume @others

[files]
../common/mub_ram_1r1w.sv
../rx_buf/formal_rx_buf.sv
