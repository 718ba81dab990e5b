# sur_crc32 at 28 bytes, as the sanitizer uses it for beat 2

[gold]
read_verilog -D SYNTHESIS -I rtl/include rtl/sur_crc32.v
chparam -set BYTES 28 sur_crc32
prep -top sur_crc32

[gate]
read_verilog -D SYNTHESIS -I rtl/include @GATE@/sur_crc32.v
chparam -set BYTES 28 sur_crc32
prep -top sur_crc32

[strategy sat]
use sat
depth 1
