from .crc8 import crc8
from .scoreboard import Expectation, Scoreboard
from .wwk_model import (EEP, EOP, Packet, Route, RouterModel, UnpredictableRoute, build_command,
                        format_chars, header_class, normalize)

__all__ = [
    "EEP", "EOP", "Expectation", "Packet", "Route", "RouterModel", "Scoreboard",
    "UnpredictableRoute", "build_command", "crc8", "format_chars", "header_class", "normalize",
]
