.. _registers:

Registers
---------

The register map is being written with the register bank.
