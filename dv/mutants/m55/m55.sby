[tasks]
edge1
edge2
edge3
edge4
edge5
later

[options]
mode bmc
depth 2

[engines]
smtbmc bitwuzla

[script]
edge1: read_slang rtl/common/rdm_pkg.sv rtl/common/rdm_ra_pkg.sv rtl/common/rdm_ra_tables_pkg.sv rtl/chan/rdm_chan_cordic.sv rtl/ra_dem/rdm_ra_front.sv rdm_ra_front_m55.sv m55/rdm_m55_formal.sv --top rdm_m55_formal -G EDGE=1
edge2: read_slang rtl/common/rdm_pkg.sv rtl/common/rdm_ra_pkg.sv rtl/common/rdm_ra_tables_pkg.sv rtl/chan/rdm_chan_cordic.sv rtl/ra_dem/rdm_ra_front.sv rdm_ra_front_m55.sv m55/rdm_m55_formal.sv --top rdm_m55_formal -G EDGE=2
edge3: read_slang rtl/common/rdm_pkg.sv rtl/common/rdm_ra_pkg.sv rtl/common/rdm_ra_tables_pkg.sv rtl/chan/rdm_chan_cordic.sv rtl/ra_dem/rdm_ra_front.sv rdm_ra_front_m55.sv m55/rdm_m55_formal.sv --top rdm_m55_formal -G EDGE=3
edge4: read_slang rtl/common/rdm_pkg.sv rtl/common/rdm_ra_pkg.sv rtl/common/rdm_ra_tables_pkg.sv rtl/chan/rdm_chan_cordic.sv rtl/ra_dem/rdm_ra_front.sv rdm_ra_front_m55.sv m55/rdm_m55_formal.sv --top rdm_m55_formal -G EDGE=4
edge5: read_slang rtl/common/rdm_pkg.sv rtl/common/rdm_ra_pkg.sv rtl/common/rdm_ra_tables_pkg.sv rtl/chan/rdm_chan_cordic.sv rtl/ra_dem/rdm_ra_front.sv rdm_ra_front_m55.sv m55/rdm_m55_formal.sv --top rdm_m55_formal -G EDGE=5
later: read_slang rtl/common/rdm_pkg.sv rtl/common/rdm_ra_pkg.sv rtl/common/rdm_ra_tables_pkg.sv rtl/chan/rdm_chan_cordic.sv rtl/ra_dem/rdm_ra_front.sv rdm_ra_front_m55.sv m55/rdm_m55_formal.sv --top rdm_m55_formal -G EDGE=6
prep -top rdm_m55_formal
flatten
memory_map
formalff -clk2ff -ff2anyinit
rename -witness

[files]
rtl rtl
m55 dv/mutants/m55

[file rdm_ra_front_m55.sv]
--pycode-begin--
# The mutated copy of the front end, renamed so that it can sit beside the original.
import re
import subprocess
import tempfile
with tempfile.NamedTemporaryFile("r", suffix=".sv") as gate:
    subprocess.run(["python3", "dv/mutants/locate.py", "m55", ".", gate.name], check=True,
                   stdout=subprocess.DEVNULL)
    text = gate.read()
for line in re.sub(r"^module rdm_ra_front\b", "module rdm_ra_front_m55", text, flags=re.M).split("\n"):
    output(line)
--pycode-end--
