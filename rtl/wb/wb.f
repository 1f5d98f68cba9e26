// wb unit sources
