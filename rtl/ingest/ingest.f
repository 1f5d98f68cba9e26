// ingest unit sources
