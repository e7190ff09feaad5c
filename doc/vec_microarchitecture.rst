==============================================
Coot-MXE Vector Unit Microarchitecture
==============================================

1 Design
========

The vector unit is built from the matrix engine's common modules (register
slave, command ring and status table, read request multiplexer, FIFOs and
RAM wrappers) and its own units. This document gives the unit contracts,
pipelines, credits and RAMs. The behaviour at the ports is specified in
``doc/vec_interface.rst``.

2 Control and integration
=========================

3 Statistics path
=================

4 Output path
=============

5 Arithmetic units
==================
