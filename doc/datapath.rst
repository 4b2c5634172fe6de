The sections below follow the sample through the pipeline. Every width,
shift and rounding that changes a result is given, so that a model written
from them matches the outputs bit for bit.

.. include:: units/hds_in.rst

.. include:: units/hds_polar.rst

.. include:: units/hds_arg.rst

.. include:: units/hds_asin.rst

.. include:: units/hds_combine.rst
