Test plan
=========

Every test runs under ``make test`` (``dv/run_test.sh``), self-checking, on a fixed seed, with
assertions on and a random initial state. Expected values come from the C++ reference model
(``dv/model``) or from an independent implementation in the testbench written from the
specification (the NumPy SECDED matrix, the testbench SECDED encoder), never from the design.
Each section lists its tests, the requirement or specification item each checks, and what it
does not check. What is not tested yet is listed at the end and in the known-issues list.

