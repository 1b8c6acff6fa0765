# =============================================================================
# __init__.py : Toliman-BP reference model package
# =============================================================================
"""Python reference model of Toliman-BP: codes, tables, images and stimulus.

The submodules are imported explicitly (``from tolmodel import codes``), so
importing the package itself stays cheap and never loads galois.
"""
