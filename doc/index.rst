Lapwing-PTR
===========

Lapwing-PTR is an inline pre-trade risk gate for eight strategy order streams and eight exchange sessions. The
interface specification states what is seen at the ports and registers and decides any disagreement between the
RTL and the reference model. The other documents describe how the units meet it and how it is verified.

.. toctree::
   :maxdepth: 2

   interface
   core
   msgpath
   order_table
   walker
   model_checking
   test_plan
   timing
   design_review
