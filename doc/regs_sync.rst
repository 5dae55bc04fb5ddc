imb_sync coefficient bank
-------------------------

The bank of imb_sync is at 0x400 (pending copy) and 0x800 (active copy).
Word N is at byte offset 4N. A Q12.20 word uses all 32 bits. A coefficient
word uses bits 17:0 as a signed number, and a count uses bits 15:0 as an
unsigned number. The other bits are not writable and read as zero. The reset
values give a working PLL on a 50 Hz grid at the default tick of 62.5 us
(doc/sync.rst gives the tuning).

.. _sync-bank:

====  ==============  ========  ===========  ================================================
Word  Name            Format    Reset        Description
====  ==============  ========  ===========  ================================================
0     ``ofs_va``      Q12.20    0x0000_0000  Offset of va, normalised (1.0 is full scale)
1     ``gain_va``     Q3.14     0x0000_8000  Gain of va, pu per normalised unit (2.0)
2     ``ofs_vb``      Q12.20    0x0000_0000  Offset of vb
3     ``gain_vb``     Q3.14     0x0000_8000  Gain of vb
4     ``ofs_vc``      Q12.20    0x0000_0000  Offset of vc
5     ``gain_vc``     Q3.14     0x0000_8000  Gain of vc
6     ``kp``          Q3.14     0x0000_F146  PLL proportional gain, pu per turn (3.770)
7     ``ki``          Q-4.22    0x0000_B5EB  PLL integral gain per tick, pu per turn (0.011103)
8     ``freq_lo``     Q12.20    0x000E_6666  Lower frequency limit, pu (0.9)
9     ``freq_hi``     Q12.20    0x0011_999A  Upper frequency limit, pu (1.1)
10    ``dsogi_k``     Q3.14     0x0000_5A82  DSOGI gain k (1.4142)
11    ``theta_step``  Q-7.25    0x0001_999A  f_base Ts, turns per tick at 1.0 pu (0.003125)
12    ``w_step``      Q-4.22    0x0001_41B3  2 pi f_base Ts, radians per tick at 1.0 pu (0.019635)
13    ``pj_lim``      Q12.20    0x0000_71C7  Phase-jump threshold, turns (10 degrees)
14    ``lock_err``    Q12.20    0x0000_16C1  Lock window of the phase error, turns (2 degrees)
15    ``los_err``     Q12.20    0x0001_5555  Phase error that counts towards loss of sync, turns (30 degrees)
16    ``v_min``       Q12.20    0x0001_999A  Lowest abs(V+) that the PLL follows, pu (0.1)
17    ``lock_ticks``  count     0x0000_00A0  Good ticks in a row before ``locked`` (160)
18    ``los_ticks``   count     0x0000_0640  Bad ticks in a row before ``loss_of_sync`` (1,600)
====  ==============  ========  ===========  ================================================

``ki``, ``theta_step`` and ``w_step`` are small, so their formats keep 22, 25
and 22 fraction bits and each default has 16 or 17 significant bits. Their
18-bit words must stay positive, which bounds them to 0.031, 0.0039 and
0.031. If you change the carrier frequency, scale ``theta_step``, ``w_step``
and ``ki`` with the new tick, and keep ``w_step * freq_hi`` below 2^17.
