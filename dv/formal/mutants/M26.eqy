# =============================================================================
# M26.eqy : rx codeset inverse stage-two sum width, equivalence
# =============================================================================
# The wider cast only adds a top bit that the 18-bit register drops, so the
# gate netlist must match the gold one partition by partition.

[gold]
plugin -i slang
read_slang --ignore-assertions -F @ROOT@/rtl/common/common.f -F @ROOT@/rtl/macros/macros.f @ROOT@/rtl/rx/mub_rx_pkg.sv @ROOT@/rtl/rx/mub_rx_ccdm.sv --top mub_rx_ccdm
prep -top mub_rx_ccdm

[gate]
plugin -i slang
read_slang --ignore-assertions -F @ROOT@/rtl/common/common.f -F @ROOT@/rtl/macros/macros.f @ROOT@/rtl/rx/mub_rx_pkg.sv @MUTANT@ --top mub_rx_ccdm
prep -top mub_rx_ccdm

# Tool-generated names differ between the versions, so only named nets are
# matched
[match *]
gold-nomatch \$*
gold-match *

[strategy sat]
use sat
depth 5
