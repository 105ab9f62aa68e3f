# The multiplicand is 17 bits wide, so the extra sign bit of the 18-bit cast
# is cut off on assignment and the operands are unchanged. Every lane forms
# its operands alike, so two lanes (VLEN=32) stand for any width.
[gold]
read_slang -DSYNTHESIS -I gold/pkg -G VLEN=32 gold/pkg/sy_pkg.sv gold/vector/sy_vmac.sv --top sy_vmac
prep -top sy_vmac

[gate]
read_slang -DSYNTHESIS -I gate/pkg -G VLEN=32 gate/pkg/sy_pkg.sv gate/vector/sy_vmac.sv --top sy_vmac
prep -top sy_vmac

[strategy simple]
use sat
depth 1
