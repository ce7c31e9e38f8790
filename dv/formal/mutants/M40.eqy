# =============================================================================
# M40.eqy : STS power low-part square width (real rail), equivalence
# =============================================================================
# The product of two 11-bit values fits the 22-bit result, so the wider cast
# changes no bit that the result keeps, and the gate netlist must match the
# gold one partition by partition.

[gold]
plugin -i slang
read_slang --ignore-assertions @ROOT@/rtl/common/mub_pkg.sv @ROOT@/rtl/sts/mub_sts_fp.sv --top mub_sts_fp
prep -top mub_sts_fp

[gate]
plugin -i slang
read_slang --ignore-assertions @ROOT@/rtl/common/mub_pkg.sv @MUTANT@ --top mub_sts_fp
prep -top mub_sts_fp

# Tool-generated names differ between the versions, so only named nets are
# matched
[match *]
gold-nomatch \$*
gold-match *

[strategy sat]
use sat
depth 5
