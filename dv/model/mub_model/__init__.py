# ==============================================================================
# __init__.py : Mirabilite-UWB reference model
# ==============================================================================

from .framing import crc32, hcs, phy_header, parse_phy_header
from .mapping import RATES
from .tx import TxFrame, frame_samples, transmit

__all__ = ["RATES", "TxFrame", "crc32", "frame_samples", "hcs", "parse_phy_header",
           "phy_header", "transmit"]
