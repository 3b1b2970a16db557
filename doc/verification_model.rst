.. ============================================================================
.. verification_model.rst : transaction-level reference model
.. ============================================================================

==========================================
Brisket-dToF reference model (bk_model)
==========================================

1 Model
=======

``bk_model`` is a bit-exact transaction-level Python model of the coarse path
of the sensor-die block, written from the datapath specification, the
interface specification and the pile-up unit specification. It works on one
column at a time. Per-shot event lists of every channel and of the reference
lane go in, and the expected coarse histograms, counters, echoes and record
beats come out. It has no notion of cycles except the arrival cycle of each
event, which the order, port-contract and attribution rules need. A float64
NumPy model beside it sets the error limits of the logarithm and of the
corrected rate.

The modules are listed below.

=================  ===========================================================
Module             Content
=================  ===========================================================
``config``         register map, ``Context`` built from shadow values with the
                   commit clamps, reset context
``ingress``        channel and reference lanes of one shot, entry records,
                   shot attribution by arrival cycle
``admission``      prediction of the all-kept case, rule checks of an observed
                   outcome
``hist``           12-bit saturating event, truncation and entry counts, word
                   packing and addresses
``cordic``         the hyperbolic CORDIC logarithm, scalar and vectorized
``pileup``         ``T``, ``S``, ``E``, ``L``, ``H``, corrected rate, flags,
                   ambient sum and the expected output beats of a coarse job
``float_model``    float64 logarithm and corrected rate, error limits
``peak``           threshold, suppression, four strongest, echo values
``records``        header and echo beats, stream splitting and structure checks
``column``         ``ColumnModel`` tying the above together per column
=================  ===========================================================

2 Exact predictions
===================

The model predicts the values below exactly, so a testbench compares them for
equality.

=====================================  =======================================
Quantity                               Condition
=====================================  =======================================
Offered bins and entry records         always
Order and port-contract errors         always, with the previous arrival cycle
                                       of the lane carried across shots and
                                       columns
Kept events and truncation bins        for a channel that offers at most
                                       ``G`` events in the shot, whatever the
                                       other channels offer (every event is
                                       then kept)
Event, truncation and entry counts     from the predicted or the observed
                                       admission outcome of every channel and
                                       shot
Per-channel event counters             as above
Reference counts and no-reference      always
``lambda``, ``live`` and flags         from the column counts
``A_sum``                              from the column counts
Echoes and record beats                from the column counts, with the
                                       column address, sequence number and
                                       overrun flag supplied by the testbench
=====================================  =======================================

3 Rule checks
=============

Admission under contention depends on cycle timing that the model does not
reproduce. For a channel that offers more than ``G`` events the testbench
observes the outcome (kept bins, truncation bin, entry records written) and
the model checks the rules below, then uses the observed outcome for the
histograms. A channel whose outcome is not observed is marked unknown, and
its echoes are left out of the prediction, which is how the isolation test
predicts the records of the channels that stay within ``G``.

=========================  ===================================================
Rule                       Check
=========================  ===================================================
Prefix                     the kept bins are the first offered bins, in order
Guarantee                  at least ``min(G, offered)`` events are kept
Cap                        at most 16 events are kept
Truncation                 the truncation bin is the first offered bin not
                           kept, and none is written when all are kept
Entry records              a record is written exactly when its region start
                           bin is not after the truncation bin
Pool                       non-guaranteed kept events of one engine and shot
                           number at most ``112 - ENG_CH * G``
=========================  ===================================================

Record streams are also checked for structure: a header first, a count equal
to the number of echo beats, ``tlast`` on the final beat only, reserved bits
zero, echoes ordered by channel and index, and the echo ``no_ref`` equal to
the header's.

4 Bounds
========

The logarithm is the only inexact step of the coarse path, because ``L``,
``H`` and ``M`` are exact integers. The limits below come from the float64
model.

=======================  =============  ======================================
Quantity                 Limit          Basis
=======================  =============  ======================================
``lambda``               0.70 LSB       against ``2^11 ln(L / M)`` over every
                                        pair ``1 <= M <= L <= 4095``, largest
                                        error 0.667 LSB at ``L = 3692``,
                                        ``M = 2327``, RMS 0.30 LSB
``A_sum``                ``P`` x 0.70   sum of ``P`` bins
                         LSB
Threshold, confidence    exact          the integer forms agree with the float
                                        forms except on the boundary itself
=======================  =============  ======================================

The bit-exact model and the float model were compared over all 8,386,560
operand pairs with the vectorized lane. The self-tests repeat the comparison
on 200,000 random pairs and every ``L`` with ``M = 1`` and ``M = L - 1``, and
they check that ``x``, ``y`` and ``z`` stay inside 20, 21 and 20 bits.

5 Decisions
===========

Where the specification leaves a choice open, the model takes the reading
below. A difference from the design on one of these points is settled in the
specification, not in the model.

=========================================  ===================================
Question                                   Reading taken
=========================================  ===================================
Does an event dropped for order take part  No. It neither counts as a
in the four-cycle rule?                    port-contract error nor moves the
                                           previous arrival cycle, because
                                           the rule lists the order drop
                                           first and speaks of the previous
                                           accepted timestamp.
Can one event count both errors?           No, by the reading above.
Is a disabled reference lane counted?      No. It drops every event without
                                           counting, as a disabled channel
                                           lane does.
Reference-lane counters (``CNT_SEL`` 32)   Offered and accepted count the
                                           reference bins written, truncated
                                           and not kept stay zero.
Not-kept counter                           Every offered event not kept,
                                           including those discarded after
                                           the channel's shot ended, so
                                           offered = accepted + not kept.
Truncated-shot counter                     One per channel and shot with a
                                           truncation bin.
Stamp below the skew (negative ``t``)      A port event for the dead-time
                                           tracking, never offered.
Stamp after the span end                   A port event that passes every
                                           region start, never offered.
Events of a disabled lane                  Not counted, and they do not move
                                           the previous arrival cycle of the
                                           four-cycle rule.
Entry record whose region starts at the    Written, because the region start
truncation bin                             is not after it.
Value of ``lambda`` in a no-data bin       Zero (as the pile-up unit states).
Coarse job of a disabled channel           Run like any other, so an empty
                                           histogram yields no echo.
Echo index                                 Position in the channel's list in
                                           order of range, 0 to 3.
Sequence number of a dropped column        Supplied by the testbench, so the
                                           model takes no position. The
                                           column information type carries
                                           it per column, which suggests that
                                           a dropped column consumes its
                                           number.
=========================================  ===================================

6 Limits
========

The model leaves out the zoom pass, the crosstalk canceller, the matched
filter, the range estimator and the DMA variant, which do not exist yet. It
does not model cycle timing of admission, the shot sequencer, bank release and
clear, the record buffer drop decision or register read timing. The
testbench supplies the trigger cycles, the column address, sequence number
and overrun flag, and the admission outcome of every heavily loaded channel.

7 Self-tests
============

``python3 -m pytest dv/model -q`` runs the self-tests in about three seconds
without a simulator. They cover the bin formula and gate, entry offsets at
their boundaries, order and port-contract errors, the admission rule checks,
saturation at 4095, the live-shot terms, the saturated and no-data rules, the
ambient gate with its guard clamp, the logarithm against float64, the
threshold and confidence against their float forms, suppression ties, record
encoding and column assembly.
