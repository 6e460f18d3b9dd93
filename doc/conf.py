# Sphinx configuration of the Nightjar-CC documentation (sphinx-build -b html doc <folder>).
project = "Nightjar-CC"
version = "1.0"
release = "1.0"
