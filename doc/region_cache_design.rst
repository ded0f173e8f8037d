Region Cache Microarchitecture
==============================

The region cache core runs on the home clock. Requests from the accelerator
cross into it through ``cha_rc_cdc``, go through the one-operation-a-cycle
pipeline ``cha_rc_pipe`` against the arrays of ``cha_rc_arrays``, and leave as
responses through the response buffer of the crossing. Misses wait in
``cha_rc_miss``, victims in ``cha_rc_wb``, and ``cha_rc_home`` holds one port
toward each home instance. ``cha_rc_regs`` holds the registers, counters and
error log.

Crossing
--------

Pipeline
--------

Arrays
------

Miss table
----------

Writeback table
---------------

Home ports
----------

Registers and error log
-----------------------
