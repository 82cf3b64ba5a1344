Igil-PUF verification
=====================

The block is verified by self-checking simulation of every unit and of the whole
block, by formal proofs at small sizes, by line, branch and cover-point coverage,
and by deliberate one-line test bugs (mutants). Expected values come from the
transaction-level model in ``dv/model`` or from an independent implementation,
never from the design.

Test plan
---------

Cover points
------------

Coverage
--------

Formal proofs
-------------

Constant time
~~~~~~~~~~~~~

Information flow, zeroize and ordering
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Mutants
-------
