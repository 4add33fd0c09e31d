Memmingen-CICQ verification
===========================

The block is verified by simulation against a transaction-level reference
model, by formal proofs of its invariants at a small size, by coverage of the
RTL and of a list of cover points, and by deliberate test bugs (mutants). The
reference model, the adapter models and the tests are written from
``interface.rst``.

Test plan and cover points
--------------------------

Formal proofs
-------------

Corner cases and seeds
----------------------
