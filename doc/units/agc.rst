Gain
====

The gain unit (``rft_agc``) applies each track's digital fine gain to the
front end's samples and drives the AFE control bus, which carries the coarse
VGA code and the offset-DAC code of every track to the AFE. In this release
the fine gain and the VGA code come from AGC_CFG. The decision-directed gain
loop that will drive both is later work, and AGC_LOOP has no effect yet.

Ports
-----

=================== ====== ========== ==============================================
Port                Dir    Width      Description
=================== ====== ========== ==============================================
``fe_valid``        in     1          Front-end word
``fe_track``        in     2
``fe_sample``       in     10
``fe_flags``        in     3
``fe_ofs_code``     in     8          The track's current offset-DAC code
``lregs_trk_ctrl``  in     32·TPL     TRK_CTRL per track (ENABLE)
``lregs_agc_cfg``   in     32·TPL     AGC_CFG per track (FINE_GAIN, VGA_CODE)
``lregs_agc_loop``  in     32·TPL     AGC_LOOP per track, not used yet
``agc_valid``       out    1          Gain word
``agc_track``       out    2
``agc_sample``      out    10         Sample after fine gain, LSB = half an ADC code
``agc_flags``       out    3          Flags of the front-end word, unchanged
``afe_valid``       out    1          One AFE code update in this cycle
``afe_track``       out    2          Slot of the track the update is for
``afe_vga``         out    8          VGA code, unsigned
``afe_offset``      out    8          Offset-DAC code, two's complement
=================== ====== ========== ==============================================

Every output is a register and is zero while the unit is in reset, except
``agc_track``. It is 3 in reset, one slot behind the front end's slot counter,
so the slots of the gain words advance by one from the first cycle after
reset.

Fine gain
---------

A front-end word that enters in cycle c leaves in cycle c + 1 with the same
valid bit, slot and flags, and with

.. code-block:: text

   agc_sample = sat((fe_sample * FINE_GAIN + 2^7) >> 8, 10)

where FINE_GAIN is the unsigned AGC_CFG bits 9:0 of the word's track, read
in cycle c, ``>>`` is an arithmetic shift (floor) and ``sat(a, 10)`` clamps
to −512 to 511. The reset gain 0x100 passes samples unchanged, and the range
runs from 0 to 1023/256 (just under 4). An invalid word carries sample zero,
so it leaves as zero.

AFE control bus
---------------

Each track k below TPL has a record of the codes last sent to the AFE. In
the cycle c in which the word of slot k is at the unit's input, valid or not,
the unit sends an update if

* this is the track's first slot since reset,
* ENABLE of track k is high and was low in the track's previous slot, or
* the VGA code (AGC_CFG bits 23:16) or ``fe_ofs_code`` differs from the
  record.

The update appears in cycle c + 1 with ``afe_track`` = k, the VGA code and
``fe_ofs_code``, in the same cycle as the track's gain word, and the record
takes both codes. In a cycle without an update the code outputs follow the
slots and carry no meaning. The bus therefore carries at most one update per cycle, and
only in the slot of the track it is for. Slots at or above TPL never send.

Updates are sent whether the track is enabled or not, so the AFE always holds
the register values of a disabled track (the front end keeps OFS_INIT as the
offset code of a disabled track). When a track is enabled, one update is sent
in its next slot even if no code changed. After reset, each track sends one
update with VGA_CODE and OFS_INIT in its first slot.

A code that changes and changes back between two slots of the same track is
never sent, because the unit only compares in the track's slot.
