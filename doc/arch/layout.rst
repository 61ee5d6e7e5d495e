Unit layouts and the clock budget
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole design does not fit the layout flow's memory, so each unit is
placed and routed alone with a clock tree of its own. When the units are
joined, every tree is padded at its root to one insertion delay, the target
below, so a flip-flop in one unit and a flip-flop in its partner see the
clock at about the same time. Each unit's ports are timed against that
joined picture rather than against the ideal clock at the port.

.. list-table::
   :header-rows: 1

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - Clock insertion delay target
     - 250 ps
     - 125 ps
   * - Skew between units (clock uncertainty)
     - 50 ps (setup)
     - 25 ps (hold)
   * - Input delay from the launching partner
     - 1,200 ps (maximum)
     - 20 ps (minimum)
   * - Output delay to the capturing partner
     - 1,200 ps (maximum)
     - -20 ps (minimum)

The figures are set once in ``syn/config.mk``. The MSHR's routed trees
reached its clock pins between 102 ps (BC) and 235 ps (WC), and the larger
units have one more level of clock buffers at most, so we took 250 ps at WC.
A chain of ASAP7 clock buffers is about half as slow at BC as at WC, which
gives 125 ps for the same tree at BC. The skew figures cover the spread of a
partner's own tree and what is left after padding.

Constraints
^^^^^^^^^^^

``syn/constraint.sdc`` has the real clock ``clk`` and two virtual clocks of
the same period: ``partner_launch`` for the input delays and
``partner_capture`` for the output delays. Both carry the target as their
source latency. A network latency would be lost, because clock tree
synthesis marks every clock propagated, and on a virtual clock that drops
the network latency without a warning. The first layouts under this scheme
lost it that way, so ``syn/corners.tcl`` reads ``syn/constraint.sdc`` again
before it times the routed unit. The skew figures are set as clock uncertainty only between a
virtual clock and ``clk`` (and between the two virtual clocks), so paths
inside a unit are not charged for them.

The flow reads one SDC for both corners, and OpenSTA takes a clock's
``-max`` latency for the launch of a setup check and its ``-min`` latency
for the capture, the other way round for hold. The launching partner
therefore has ``-max`` 250 ps and ``-min`` 125 ps, while the capturing
partner has ``-min`` 250 ps and ``-max`` 125 ps. This way a setup check
sees 250 ps on both partner edges and a hold check sees 125 ps, which is
what we want for setup at WC and hold at BC.

Before clock tree synthesis (``make synth`` and the early steps of ``make
pnr``) ``clk`` is ideal with a latency of 250 ps, so an input still gets
1,800 ps to its first flip-flop and an output 1,800 ps from its last, as
after the tree is built. Once the clock is propagated that ideal latency no
longer applies.

Note that the same SDC serves both corners. Setup at BC is checked with the
250 ps partners against a faster tree, and hold at WC with the 125 ps
partners against a slower one. Both checks are stricter than the joined
design needs, and the hold check at WC can ask hold repair for a few
buffers on inputs that reach a flip-flop directly.

Insertion check
^^^^^^^^^^^^^^^

After routing, ``syn/corners.tcl`` reports the earliest and latest rising
clock edge at the clock pins of the unit's flip-flops and macros at each
corner, and ``scripts/pnr_report.py`` prints them beside the target. The
layout fails when the latest arrival is above the target at either corner.
A shorter tree is padded up to the target where the units are joined, and
the skew that the padding leaves is inside the uncertainty. A longer tree
cannot be shortened there.

A port-to-port path that still misses setup under these budgets gets a
register at the unit edge.
