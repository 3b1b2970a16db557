# =============================================================================
# __init__.py : Brisket-dToF transaction-level reference model
# =============================================================================

from .admission import (Outcome, check_pool, check_shot, entries_due,
                        nonguaranteed_kept, outcome_from_kept, predict_all_kept)
from .column import REF_LANE, ColumnInfo, ColumnModel, Counters, ShotResult
from .config import ChanCfg, Context, reg_gate, reg_skew
from .cordic import cordic_ln
from .float_model import LAMBDA_BOUND_LSB, corrected_float, lambda_float
from .hist import ColumnHist, pack_words, unpack_words
from .ingress import (REGION_GATE, REGION_SPAN, Entry, LaneResult, attribute_shots, coarse_bin,
                      entry_offset, ingress_shot, ref_shot)
from .peak import PeakEcho, confidence, detect, intensity, passes_threshold
from .pileup import PileupOut, ambient_gate, ambient_sum, corrected, lam_beats
from .records import (Echo, Header, check_column, column_beats, decode_echo,
                      decode_header, encode_echo, encode_header, split_columns)
