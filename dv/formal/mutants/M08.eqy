# =============================================================================
# M08.eqy : rake tracking magnitude saturation compare, equivalence
# =============================================================================
# At the boundary value both compares give the all-ones magnitude, so the
# gate netlist must match the gold one partition by partition.

[gold]
plugin -i slang
read_slang --ignore-assertions @ROOT@/rtl/common/mub_pkg.sv @ROOT@/rtl/rake/mub_rake_pkg.sv @ROOT@/rtl/rake/mub_rake_cordic.sv @ROOT@/rtl/rake/mub_rake_track.sv --top mub_rake_track
prep -top mub_rake_track

[gate]
plugin -i slang
read_slang --ignore-assertions @ROOT@/rtl/common/mub_pkg.sv @ROOT@/rtl/rake/mub_rake_pkg.sv @ROOT@/rtl/rake/mub_rake_cordic.sv @MUTANT@ --top mub_rake_track
prep -top mub_rake_track

# Tool-generated names differ between the versions, so only named nets are
# matched
[match *]
gold-nomatch \$*
gold-match *

[strategy sat]
use sat
depth 5
