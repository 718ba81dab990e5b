# sur_ram_sp on one 256x64 macro with a 7-bit address and no padding

[gold]
read_verilog -lib dv/models/fakeram_256x64.v
read_verilog -D SYNTHESIS rtl/sur_ram_sp.v
chparam -set DEPTH 128 -set WIDTH 64 sur_ram_sp
prep -top sur_ram_sp

[gate]
read_verilog -lib dv/models/fakeram_256x64.v
read_verilog -D SYNTHESIS @GATE@/sur_ram_sp.v
chparam -set DEPTH 128 -set WIDTH 64 sur_ram_sp
prep -top sur_ram_sp

[strategy sat]
use sat
depth 5
