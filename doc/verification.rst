Verification
============

The block has one transaction-level reference model, written in Python from
:doc:`interface` alone. The top-level tests run scenarios through a SystemVerilog
testbench in the simulator, and the model turns the same scenario into the expected
per-beam output, drops and counters. The hardest units (alloc, enq, sched) also have
testbenches of their own, and the shared blocks each have a short test. Expected
values come from the model or from a model inside a unit testbench, never from the
design.

``make test`` runs every test listed in ``dv/tests.list``. A test whose status is
``known`` runs and is reported but does not fail the run. Every such test is in the
known-issues list of the README.

Testbench
---------

Scenario files
--------------

Reference model
---------------

Unit tests
----------

Test plan
---------

Cover points
------------

The coverage run (Verilator line and branch coverage, 90% of the RTL's lines and
branches) is not in CI yet, because it starts once every unit runs at the top level.
These cover points are checked then.

Mutation testing
----------------

Formal proofs
-------------

The SymbiYosys proofs at 4 queues, 2 beams, 16 buffers and 8 records are not written
yet. The RTL builds at that size, which ``make lint`` checks.

Protocol model
--------------
