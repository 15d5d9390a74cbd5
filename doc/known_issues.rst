Known issues
============

=================================================  ============================
item                                               reason
=================================================  ============================
No load line, current sensing, current balance or  These units belong to a
nonlinear transient response                       later release. ``lvr_top``
                                                   drives their nets
                                                   (``ff_droop``, ``bal_trim``,
                                                   ``nlt_hold``,
                                                   ``isn_phase_oc``,
                                                   ``isn_total_oc``) with zero.
=================================================  ============================
