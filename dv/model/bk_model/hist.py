# =============================================================================
# hist.py : expected coarse histograms of one column
# =============================================================================

import numpy as np

from .config import COARSE_BINS, COUNT_MAX, ENTRY_SLOTS, NUM_CH, REF_BINS
from .ingress import (REF_ZOOM_BINS, REGION_GATE, REGION_SPAN, REGION_ZOOM0, ZOOM_BASE,
                      ZOOM_BINS, ZOOM_WINDOWS, tuple_of)

EV_BINS_PER_CH = 864
TR_BINS_PER_CH = 1024
TR_SPAN_BASE   = 864
TR_GATE_BASE   = 896
TR_ZENTRY_BASE = 928
ZOOM_LAYOUT    = ZOOM_WINDOWS * ZOOM_BINS


def _bump(array, index):
    if array[index] < COUNT_MAX:
        array[index] += 1


class ColumnHist:
    """Event, truncation and entry counts of every channel of a column.

    All counts are 12-bit and saturate at 4095. Arrays are int64 NumPy arrays
    indexed [channel, bin]. The zoom arrays hold the 96 zoom bins (or entry
    slots, 32 per window) in layout order, and ref_zoom the 32 reference
    zoom bins.
    """

    def __init__(self, num_ch=NUM_CH):
        self.num_ch = num_ch
        self.events = np.zeros((num_ch, COARSE_BINS), dtype=np.int64)
        self.trunc  = np.zeros((num_ch, COARSE_BINS), dtype=np.int64)
        self.span   = np.zeros((num_ch, ENTRY_SLOTS), dtype=np.int64)
        self.gate   = np.zeros((num_ch, ENTRY_SLOTS), dtype=np.int64)
        self.ref    = np.zeros(REF_BINS, dtype=np.int64)
        self.zoom_events  = np.zeros((num_ch, ZOOM_LAYOUT), dtype=np.int64)
        self.zoom_trunc   = np.zeros((num_ch, ZOOM_LAYOUT), dtype=np.int64)
        self.zoom_entries = np.zeros((num_ch, ZOOM_LAYOUT), dtype=np.int64)
        self.ref_zoom     = np.zeros(REF_ZOOM_BINS, dtype=np.int64)

    def add_shot(self, ch, kept_bins, trunc_bin, entries_written):
        """Apply one channel-shot outcome, coarse or zoom (bins 768 and up)."""
        for bin_ in kept_bins:
            if bin_ >= ZOOM_BASE:
                _bump(self.zoom_events[ch], bin_ - ZOOM_BASE)
            else:
                _bump(self.events[ch], bin_)
        if trunc_bin is not None:
            if trunc_bin >= ZOOM_BASE:
                _bump(self.zoom_trunc[ch], trunc_bin - ZOOM_BASE)
            else:
                _bump(self.trunc[ch], trunc_bin)
        for entry in entries_written:
            region, _, slot = tuple_of(entry)
            if region == REGION_SPAN:
                _bump(self.span[ch], slot)
            elif region == REGION_GATE:
                _bump(self.gate[ch], slot)
            else:
                _bump(self.zoom_entries[ch], ZOOM_BINS * (region - REGION_ZOOM0) + slot)

    def add_ref(self, ref_bins):
        """Apply one shot of reference bins."""
        for bin_ in ref_bins:
            _bump(self.ref, bin_)

    def add_ref_zoom(self, ref_bins):
        """Apply one zoom shot of reference zoom bins (0 to 31)."""
        for bin_ in ref_bins:
            _bump(self.ref_zoom, bin_)

    def event_image(self, ch):
        """Channel-local event memory bins 0 to 863."""
        image = np.zeros(EV_BINS_PER_CH, dtype=np.int64)
        image[:COARSE_BINS] = self.events[ch]
        image[ZOOM_BASE:ZOOM_BASE + ZOOM_LAYOUT] = self.zoom_events[ch]
        return image

    def trunc_image(self, ch):
        """Channel-local truncation memory bins 0 to 1023."""
        image = np.zeros(TR_BINS_PER_CH, dtype=np.int64)
        image[:COARSE_BINS] = self.trunc[ch]
        image[ZOOM_BASE:ZOOM_BASE + ZOOM_LAYOUT] = self.zoom_trunc[ch]
        image[TR_SPAN_BASE:TR_SPAN_BASE + ENTRY_SLOTS] = self.span[ch]
        image[TR_GATE_BASE:TR_GATE_BASE + ENTRY_SLOTS] = self.gate[ch]
        image[TR_ZENTRY_BASE:TR_ZENTRY_BASE + ZOOM_LAYOUT] = self.zoom_entries[ch]
        return image

    def ref_image(self):
        """Reference memory bins 0 to 95, coarse then zoom."""
        return np.concatenate((self.ref, self.ref_zoom))


def pack_words(bins):
    """Pack a bin image two per 24-bit word, even bin in bits 11:0."""
    bins = np.asarray(bins, dtype=np.int64)
    return (bins[0::2] | (bins[1::2] << 12)).tolist()


def unpack_words(words):
    """Inverse of pack_words."""
    bins = []
    for word in words:
        bins.append(word & 0xFFF)
        bins.append((word >> 12) & 0xFFF)
    return np.array(bins, dtype=np.int64)


def event_word_address(local_ch, bin_):
    """Event memory word address of a channel-local bin."""
    return (local_ch * EV_BINS_PER_CH + bin_) >> 1


def trunc_word_address(local_ch, bin_):
    """Truncation memory word address of a channel-local bin."""
    return (local_ch * TR_BINS_PER_CH + bin_) >> 1
