# The immediate is 32 bits wide, so the extra sign bit of the 33-bit
# concatenation is cut off on assignment and decode is unchanged.
[gold]
read_slang -DSYNTHESIS -I gold/pkg gold/pkg/sy_pkg.sv gold/decode/sy_decode.sv --top sy_decode
prep -top sy_decode

[gate]
read_slang -DSYNTHESIS -I gate/pkg gate/pkg/sy_pkg.sv gate/decode/sy_decode.sv --top sy_decode
prep -top sy_decode

[strategy simple]
use sat
depth 1
