# =============================================================================
# vzmodel : reference model of the OFDM inner receiver
# =============================================================================

from .tx import (DEFAULT, INPUT_RMS, Config, Transmitter, TxSymbol,
                 constellation, data_count, data_mask, data_subcarriers,
                 pilot_mask, pilot_offset, preamble_mask, qam_map, quantize,
                 reference_sequence, reference_values, subcarriers, used_mask)
