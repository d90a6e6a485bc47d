Jasmine-TG design
=================

This manual describes how the units are built: their pipelines, memories and
the hazards between them. What is seen at the ports and registers is specified
in the interface specification, and that document decides wherever the two
differ.

Flow scheduler
--------------

Statistics
----------
