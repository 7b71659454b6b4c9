Remote terminal microarchitecture
=================================

This manual describes how the units of ``ep_rt`` are joined. What is seen at
the ports, registers and message RAM is specified in the remote terminal
interface specification. Types, widths and enums are defined once in
``ep_rt_pkg`` and ``ep_common_pkg``, and the register map in
``ep_rt_reg_pkg``.

Units
-----

=============== ===================== =====================================================
Unit            Files                 Job
=============== ===================== =====================================================
encoder         ``ep_mnch_enc``       common with the bus controller, one a bus
decoder         ``ep_mnch_dec``       common with the bus controller, one a bus
command unit    ``ep_rt_cmd``         commands for this RT, supersede strobe, legality
message engine  ``ep_rt_msg``         one message at a time, replies, mode codes, status
buffer manager  ``ep_rt_buf``         descriptors, buffer addresses, commit, lock, swap
host unit       ``ep_rt_host``        AXI4-Lite slave, registers, counters, interrupt,
                                      RAM arbiter, log writer, post-reset pass, SRAM
=============== ===================== =====================================================

The top level ``ep_rt`` holds the reset synchronizer, the strap
synchronizers, the two encoders and decoders and the four units. There is
one clock and one internal reset ``rst_n``. The transmitter output flops are
reset by ``rst_ni`` directly, as in the bus controller.

Contracts between units
-----------------------

Decoder words
~~~~~~~~~~~~~

Both decoders' ``word_valid``/``word_o`` go to the command unit and to the
message engine. The message engine also takes ``sync_valid``, ``sync_tag``,
``hold`` and ``receiving`` of both decoders, and drives each decoder's
``blank`` from its encoder's ``active``.

Command unit to message engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``supersede_o`` (one bit per bus) pulses in the cycle a decoder delivers a
  command for this RT, combinationally from the decoder word, the latched
  address, ``BCAST_ENABLE`` and ``ENABLE``. The message engine aborts the
  other bus's encoder from it with no further register stage, so the pins
  are idle two clocks later.
* ``cmd_valid_o``/``cmd_o`` (``rt_cmd_t``) give the validated command a few
  cycles later, after the table read, with its legality. ``cmd_valid_o`` is
  a one-cycle pulse and always follows a ``supersede_o`` of the same bus.
* ``second_valid_o``/``second_o`` (``rt_second_t``) give a valid transmit
  command for another RT that follows a receive command for this RT
  contiguously on the same bus.
* ``sender_of_broadcast`` in ``rt_cmd_t`` marks a transmit command for this
  RT that follows a broadcast receive contiguously on the same bus.

Message engine to buffer manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``start_valid``/``start`` (``rt_buf_start_t``) for every legal subaddress
  command that stores or sends data, at validation. The buffer manager reads
  the descriptor, applies a transmit swap, and answers ``start_done`` with
  the data address of word 0 (``start_addr``).
* ``rx_valid``/``rx_data``: one good receive data word, in order. The
  buffer manager writes it to the RAM within 64 clocks.
* ``tx_valid``/``tx_data``/``tx_ready``: transmit data words, read ahead,
  the first available before the reply starts.
* ``end_valid`` with ``end_commit``: the message ends, committing or not.
  ``end_done`` follows when the state and its mirror are written.

Buffer manager and host unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``lock_valid``/``lock_value``/``lock_done``: a ``LOCK`` write. The host
  unit holds its write response until ``lock_done``.

Message engine and host unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``rt_cfg_t`` from the host unit's registers, ``rt_state_t`` to them.
* ``end_valid``/``end`` (``rt_end_t``)/``end_ready`` into the log writer
  and counters. The log writer holds at least two ends.
* ``failsafe``, ``reset_rt`` pulses for the interrupt causes.

Message RAM ports
~~~~~~~~~~~~~~~~~

Every block requester has one ``ram_req_t``/``ram_rsp_t`` pair into the
arbiter in ``ep_rt_host``: the command unit (table reads), the buffer
manager (descriptor, data and state rows) and the host unit's log writer and
post-reset pass. The arbiter serves one access a cycle and alternates the
block class with the host when both wait.
