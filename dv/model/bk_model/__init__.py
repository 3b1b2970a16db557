# =============================================================================
# __init__.py : Brisket-dToF transaction-level reference model
# =============================================================================

from .admission import (Outcome, check_pool, check_shot, entries_due,
                        nonguaranteed_kept, outcome_from_kept, predict_all_kept)
from .column import REF_LANE, ColumnInfo, ColumnModel, Counters, ShotResult
from .config import ChanCfg, Context, reg_gate, reg_skew, reg_walk
from .cordic import cordic_ln
from .float_model import LAMBDA_BOUND_LSB, FloatNLMS, corrected_float, lambda_float
from .hist import ColumnHist, pack_words, unpack_words
from .ingress import (REGION_GATE, REGION_SPAN, REGION_ZOOM0, Entry, LaneResult, attribute_shots,
                      coarse_bin, entry_offset, ingress_shot, ref_shot, ref_zoom_shot,
                      window_time, zoom_entry_offset, zoom_shot)
from .peak import (Filtered, PeakEcho, confidence, correlate, detect, detect_filtered, intensity,
                   matched_filter, passes_array, passes_threshold, tap_max, template_energy)
from .pileup import (PileupOut, ambient_gate, ambient_sum, corrected, corrected_from_counts,
                     corrected_ref, lam_beats, ref_beats)
from .stream import Residual, ambient, residual, sat16
from .xtalk import Canceller, ColumnResult, DropMarks, Regressor, reference_job
from .schedule import MAC_LANES_FULL, boundary_may_hold, next_address
from .records import (Echo, Header, check_column, column_beats, decode_echo,
                      decode_header, encode_echo, encode_header, split_columns)
from .zoom import (Candidate, RefStats, ZoomPlan, interpolate, plan_channel, reference_time,
                   reference_window, sat19, select, walk_index, zoom_corrected)
