# Run by Yosys (yosys -c). The sub-modules that are laid out on their own are black boxes in the
# parent's netlist. Their instances are removed and their pins become ports of the parent, so that
# the parent's own logic is laid out and timed against the same port budget as every unit. Clock
# pins of the boxes are dropped, because each piece has its own clock port.
yosys -import

foreach lib $::env(EVERT_LIBS) {
  read_liberty -lib $lib
}
read_verilog -sv $::env(EVERT_BOXES)
read_verilog $::env(EVERT_IN)
hierarchy -top $::env(EVERT_TOP)

select -set boxes {*}[lmap box $::env(EVERT_CELLS) {string cat t:$box}]
select -set outputs o:*
expose -evert -sep _ @boxes
delete -port o:*_$::env(EVERT_CLOCK) @outputs %d

write_verilog -noexpr -noattr $::env(EVERT_OUT)
