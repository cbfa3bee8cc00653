Running the checks
==================

You need Verilator 5.052, slang, Verible, Yosys with ``read_slang``, and
SymbiYosys with Yices for the proofs. Synthesis and layout need the OpenROAD
flow scripts, with ``FLOW_HOME`` set to their ``flow`` folder.

Make targets
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - What it runs
   * - ``make lint``
     - Verilator ``-Wall`` and slang on the three builds
   * - ``make -j4 test``
     - unit and top-level tests of the Large and Small builds, built with
       coverage
   * - ``make test-reduced``
     - top-level, RAM wrapper and line buffer tests of the reduced build,
       outside CI
   * - ``make coverage``
     - line, branch and cover-point report of the last ``make test``
   * - ``make elab``
     - Yosys elaboration checks on the three builds
   * - ``make formal``
     - the SymbiYosys proofs
   * - ``make mutants``
     - the mutant table against the unit tests
   * - ``make ci``
     - everything that CI runs
   * - ``make model``
     - the rumur protocol models (needs the rumur package), outside CI
   * - ``make regress``
     - test_random_stress on many seeds per build, outside CI
   * - ``make synth``
     - synthesis and two-corner timing on ASAP7
   * - ``make synth-arrays``
     - inferred arrays over the flow's limit, with Yosys
   * - ``make synth-stat``
     - word-level size of each module of a unit before mapping
   * - ``make synth-top-blackbox``
     - the glue of ``rim_top``, with the units as black boxes
   * - ``make sta-bottom-up``
     - ``rim_top`` timed from the glue and the unit netlists
   * - ``make pnr``
     - unit layout on ASAP7
   * - ``make test-netlist-top``, ``make test-netlist-top-reset``
     - top-level tests and the reset test on the synthesized Small
       ``rim_top``

:doc:`verification` describes the test targets and :doc:`implementation`
the synthesis and layout targets.

Continuous integration
----------------------

CI runs ``.ci/run``, which installs what is missing and calls ``make ci`` with
half as many make jobs as the machine has cores (``CI_JOBS`` overrides it).
That target runs ``make lint``, ``make test``, ``make elab``, ``make formal``
and ``make mutants`` side by side, and ``make coverage`` once the tests are
done. The tests are built once, with coverage, and ``make coverage`` reads the
data files that they leave.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Run
     - Time
     - Conditions
   * - ``.ci/run`` from a clean clone of 02947c7
     - 1,464 s
     - eight cores shared with a synthesis run and bottom-up timing runs,
       three make jobs. The Large top-level list of 185 tests took 1,009 s
       with its build.
   * - ``.ci/run`` from a clean clone of 98bc4b4
     - 1,357 s
     - eight cores shared with bottom-up timing runs and netlist tests,
       three make jobs. The Large top-level list of 184 tests took 959 s
       with its build.
   * - ``.ci/run`` from a clean clone of 0924b75
     - 1,535 s
     - eight cores shared with a layout run, a synthesis run and other
       simulation runs, three make jobs. The Large top-level list of 184
       tests took 1,295 s with its build.
   * - ``.ci/run`` from a clean clone of 4f90deb
     - 1,448 s
     - eight cores shared with up to six synthesis runs and other
       simulation runs, three make jobs. The Large top-level list of 180
       tests took 1,139 s with its build. The 30 mutant copies are removed
       once their tests have run, and each testbench build drops its
       precompiled headers and objects, because a run that kept them
       filled the disk of a CI machine.
   * - ``.ci/run`` from a clean clone of e3919f5
     - 1,037 s
     - eight cores shared with a layout run, bottom-up timing runs and
       synthesis runs, three make jobs. The Large top-level list of 158
       tests took 958 s with its build.
   * - ``.ci/run`` from a clean clone of c04b639
     - 1,168 s
     - eight cores shared with two layout runs and a synthesis run, three
       make jobs. The Large top-level list of 135 tests took 1,109 s with
       its build.
   * - ``.ci/run`` from a clean clone of 2b4ab36
     - 3,166 s
     - eight cores shared with a layout run, a synthesis run and other
       simulation builds, three make jobs. The Large top-level list of 102
       tests took 3,158 s with its build, most of it compiling the
       testbench classes with coverage.
   * - ``.ci/run`` from a clean clone of 6fc95a7
     - 3,142 s
     - eight cores shared with a layout run, a synthesis run, a stress sweep
       and other simulation builds, four make jobs. The Large top-level
       list of 96 tests took 3,003 s with its build.
   * - ``.ci/run`` from a clean clone of c156126
     - 1,246 s
     - eight cores, nothing else running, four make jobs. The Large
       top-level list of 94 tests took 929 s after a build of 586 s.
   * - ``.ci/run`` from a clean clone of 6cec47a, limited to two cores with
       ``taskset -c 0,1``
     - 4,172 s
     - one make job, the other six cores busy with synthesis, layout and
       simulation. The 30 mutants took about 21 minutes, the Large top-level
       testbench build 795 s and the Small one 222 s.

Both runs had an empty ``HOME``. The aim for CI is 30 minutes, and its limit
is 120 minutes on two cores.
