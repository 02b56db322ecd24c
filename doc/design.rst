Kinglet-DAQ design
==================

This document describes how the chip implements the interface specification
and the cascade port specification. Each detector block has its own lane,
which runs at one sample per cycle with four channels in rotation and never
stalls. Everything after the lanes is shared. The block builder takes one hit
per cycle from all lanes, admission decides which singles enter the shared
buffer, and the merge releases them in time order. The cascade unit sends them
to the other chip of a two-chip ring and joins them with that chip's singles
into the ring stream, the coincidence unit pairs the ring stream, and the
egress schedules all classes onto the output stream. ``kgl_ctrl`` holds the
registers, counters and the time base.

Every stage is sized for 450 MHz at the slow ASAP7 corner, where a 32-bit add
takes about 1.1 ns and a 16 x 16 multiply about 1.5 ns of the 2.22 ns cycle.
A stage therefore holds one add, one narrow multiply or one wide compare.
Wider multiplies are split over two stages, and configuration is registered
before it fans out.

Latency budget
--------------

A single whose sample count is more than 256 samples behind the time base
when it reaches the singles buffer is late and lost, so the path from a
single's time to the buffer must stay below that bound. The worst case is a
hit at the longest effective hold-off in a 32-block build, with the largest
negative time corrections.

.. list-table::
   :header-rows: 1

   * - Contribution
     - Samples
     - Source
   * - crossing before the arrival instant is impossible, walk, fine and
       coarse offsets at their negative limits, and the fraction
     - 13.3
     - 2 + 2 + 8 + 63/64
   * - effective hold-off, after which the hit leaves the lane
     - 192
     - specification limit
   * - lane output pipeline, 27 cycles after channel 0 of ``a + Heff``
     - 6.75
     - ``kgl_lane``
   * - skid buffer, round-robin wait at 32 blocks and block builder, 53 cycles
     - 13.25
     - ``kgl_blockbuild``
   * - admission decision, 8 cycles
     - 2
     - ``kgl_admit``
   * - lane skew and the time base step
     - 1
     - four cycles at most
   * - total
     - 228.3
     -

The margin is about 27 samples. The admission checker asserts the bound on
every single.

Throughput
----------

.. list-table::
   :header-rows: 1

   * - Path
     - Rate
   * - lane input
     - one sample per cycle per lane, never stalled
   * - hits per block
     - at most one per effective hold-off, so at most 4.7 M/s
   * - block builder and admission
     - one hit or single per cycle, 450 M/s for the chip
   * - merge
     - one single per cycle while winners come from different blocks, and
       one per ``log2(NUM_BLOCKS) + 2`` cycles when one block wins repeatedly
       (64 M/s at 32 blocks)
   * - cascade unit
     - one single per two cycles on the link and through the ring merge
       (225 M/s)
   * - coincidence unit
     - one single per cycle in each window processor
   * - egress
     - one beat per cycle; the 10 Gb/s payload link takes 25 beats in every
       72 cycles (156.25 M beats/s), and singles take 2 beats, coincidences 3

At the nominal 8 M singles/s the singles list needs 16 M beats/s and the
coincidences a few M beats/s, which leaves about 130 M beats/s for snapshots.

.. include:: design_lane.rst

.. include:: design_build_admit.rst

.. include:: design_merge_coinc.rst

.. include:: design_cascade.rst

.. include:: design_egress.rst

.. include:: design_ctrl.rst
